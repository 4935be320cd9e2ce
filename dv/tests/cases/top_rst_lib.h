/* Idaho-SCP whole-complex programs of hart restart (top_rst_*): control-core helpers. The
 * restart sequences follow the hart run controller page ("Restart sequence", "Restart with a
 * context") and the context transfer queue page ("Use in the hart restart sequence").
 * Static functions: each control-core part includes this header once, after top_ctrl_lib.h.
 */
#ifndef TOP_RST_LIB_H
#define TOP_RST_LIB_H

#include "top_ctrl_lib.h"
#include "top_rst.h"
#include "top_expected.h"

#define RST_ERR_SEQ     20  /* a restart sequence did not reach the expected state */
#define RST_ERR_FLAGS   21  /* a restart set QUIESCE_TIMEOUT or CANCEL_TIMEOUT */
#define RST_ERR_CTQ     22  /* the queue did not finish a hand-over, or holds a hart */
#define RST_ERR_CTX     23  /* a context start saw a wrong register, or none was counted */
#define RST_ERR_STARTS  24  /* a hart's start count is not the number of its starts */
#define RST_ERR_MIDRUN  25  /* the hart had already finished before its mid-run restart */
#define RST_ERR_FAULT   26  /* the forbidden queue accesses did not both fault */
#define RST_ERR_WDT     27  /* watchdog status or stage wrong */
#define RST_ERR_CFGERR  28  /* a register access was not answered as the page says */

#define RST_MODE_PLAIN  0u  /* RESTART: release at HART_RESTART_PC */
#define RST_MODE_HOLD   1u  /* RESTART with RESTART_HOLD, then release by clearing it */
#define RST_MODE_CTX    2u  /* RESTART_HOLD, then a register-load hand-over, then release */

#define RST_STATE_IDLE  0u
#define RST_STATE_HELD  3u

static const uint32_t rst_expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

/* The known-good context of the hart being restarted, in the private DTCM window. */
static uint32_t rst_ctx[RST_CTX_WORDS];

static uint32_t hrc_rd(uint32_t off) {
  return top_rd32(IDSCP_HRC_BASE + off);
}

static void hrc_wr(uint32_t off, uint32_t v) {
  top_wr32(IDSCP_HRC_BASE + off, v);
}

static uint32_t ctq_rd(uint32_t off) {
  return top_rd32(IDSCP_CTQ_BASE + off);
}

static void ctq_wr(uint32_t off, uint32_t v) {
  top_wr32(IDSCP_CTQ_BASE + off, v);
}

static uint32_t hrc_state(uint32_t h) {
  return (hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(h)) & IDSCP_HRC_HART_STATUS_STATE_MASK) >>
         IDSCP_HRC_HART_STATUS_STATE_SHIFT;
}

/* Polls HART_STATUS.STATE of hart h until it reads <state>. */
static int hrc_wait_state(uint32_t h, uint32_t state) {
  for (uint32_t i = 0; i < 2000u; i++) {
    if (hrc_state(h) == state) return 0;
  }
  con_puts("hart ");
  con_hex(h);
  con_puts(" restart state stuck\n");
  return RST_ERR_SEQ;
}

static struct top_mbox *rst_mbox(const struct top_sys *s, uint32_t h) {
  return (struct top_mbox *)s->mbox + h;
}

static struct rst_info *rst_info(const struct top_sys *s, uint32_t h) {
  return (struct rst_info *)(s->mbox + RST_INFO_OFF) + h;
}

static uint32_t rst_starts(const struct top_sys *s, uint32_t h) {
  return ((volatile struct top_mbox *)rst_mbox(s, h))->pad[0];
}

/* Probe, windows, argument block, mailboxes and release of every hart at the image entry. */
static int rst_setup(struct top_sys *s, uint32_t passes, uint32_t hang, uint32_t beat,
                     uint32_t fault, uint32_t stream, uint32_t sw_rx) {
  volatile struct rst_args *a = (volatile struct rst_args *)TOP_ARGS;
  int rc = top_probe(s);
  if (rc != 0) return rc;
  rc = top_set_windows();
  if (rc != 0) return rc;
  a->passes = passes;
  a->hang_hart = hang;
  a->beat = beat;
  a->fault_hart = fault;
  a->stream = stream;
  a->sw_rx = sw_rx;
  if (a->passes != passes || a->hang_hart != hang || a->fault_hart != fault) return TOP_ERR_ARGS;
  for (uint32_t h = 0; h < s->nharts; h++) {
    struct rst_info *in = rst_info(s, h);
    rst_mbox(s, h)->pad[0] = 0;
    in->entry = 0;
    in->ctx_ok = 0;
    in->ctx_bad = 0;
    in->faults = 0;
  }
  return top_write_args(s, s->nharts, TOP_CRC_LEN);
}

static int rst_release_all(const struct top_sys *s) {
  for (uint32_t h = 0; h < s->nharts; h++) {
    int rc = top_release(h, TOP_CMP_ENTRY);
    if (rc != 0) return rc;
  }
  return 0;
}

/* Waits until hart h has counted at least n starts. */
static int rst_wait_starts(const struct top_sys *s, uint32_t h, uint32_t n) {
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (rst_starts(s, h) >= n) return 0;
  }
  con_puts("hart ");
  con_hex(h);
  con_puts(" did not start\n");
  return TOP_ERR_TIMEOUT;
}

static int rst_check_flags(uint32_t h) {
  uint32_t st = hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(h));
  if ((st & (IDSCP_HRC_HART_STATUS_QUIESCE_TIMEOUT_MASK |
             IDSCP_HRC_HART_STATUS_CANCEL_TIMEOUT_MASK)) != 0u) {
    con_puts("restart time-out flags ");
    con_hex(st);
    con_putc('\n');
    return RST_ERR_FLAGS;
  }
  return 0;
}

/* Writes the context of hart h (see top_rst.h) into rst_ctx, restart pc <pc>. */
static void rst_build_ctx(uint32_t h, uint32_t pc) {
  for (uint32_t r = 1; r < 32u; r++) rst_ctx[r - 1u] = rst_ctx_value(r, h);
  rst_ctx[2 - 1] = 0x80040000u - (h << 12);  /* sp: the entry sets it again */
  rst_ctx[3 - 1] = 0x80010800u;              /* gp: __global_pointer$ of the compute image */
  rst_ctx[4 - 1] = h;                        /* tp: the hart index */
  rst_ctx[10 - 1] = RST_FROM_CTX;            /* a0 */
  rst_ctx[RST_CTX_WORDS - 1u] = pc;
}

/* Starts a register-load hand-over of rst_ctx from the private DTCM window to the harts of
 * <mask> (CONFIG: COUNT 32, BCAST, LOAD, SRC). */
static void rst_ctx_start(uint32_t mask) {
  /* rst_ctx is ordinary memory: without this barrier the compiler may move its last stores
   * past the CONFIG write, and the source reader may read a word before it is written. */
  __asm__ volatile("" ::: "memory");
  ctq_wr(IDSCP_CTQ_SRC_ADDR_OFFSET, (uint32_t)rst_ctx);
  ctq_wr(IDSCP_CTQ_CONFIG_OFFSET,
         mask | (RST_CTX_WORDS << IDSCP_CTQ_CONFIG_COUNT_SHIFT) | IDSCP_CTQ_CONFIG_BCAST_MASK |
             IDSCP_CTQ_CONFIG_LOAD_MASK | IDSCP_CTQ_CONFIG_SRC_MASK);
}

/* Waits until the queue is no longer busy and holds none of the harts of <mask>. */
static int rst_ctq_wait_held(uint32_t mask) {
  for (uint32_t i = 0; i < 4000u; i++) {
    uint32_t st = ctq_rd(IDSCP_CTQ_STATUS_OFFSET);
    if ((st & IDSCP_CTQ_STATUS_BUSY_MASK) == 0u) {
      if ((st & ((mask << IDSCP_CTQ_STATUS_HELD_SHIFT) | IDSCP_CTQ_STATUS_SRC_ERR_MASK)) != 0u) {
        break;
      }
      return 0;
    }
  }
  con_puts("queue status ");
  con_hex(ctq_rd(IDSCP_CTQ_STATUS_OFFSET));
  con_putc('\n');
  return RST_ERR_CTQ;
}

static int rst_ctq_wait(void) {
  return rst_ctq_wait_held(0xFu);
}

/* Restarts hart h through the hart run controller in one of the RST_MODE_* ways and waits
 * until the sequence is back in IDLE (and, with a context, the hand-over is done). */
static int rst_restart(const struct top_sys *s, uint32_t h, uint32_t mode) {
  const uint32_t run = IDSCP_HRC_HART_CTRL_FETCH_EN_MASK;
  int rc;
  hrc_wr(IDSCP_HRC_HART_RESTART_PC_OFFSET(h), TOP_CMP_ENTRY);
  if (mode == RST_MODE_PLAIN) {
    hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(h), run | IDSCP_HRC_HART_CTRL_RESTART_MASK);
  } else {
    hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(h), run | IDSCP_HRC_HART_CTRL_RESTART_MASK |
                                              IDSCP_HRC_HART_CTRL_RESTART_HOLD_MASK);
    rc = hrc_wait_state(h, RST_STATE_HELD);
    if (rc != 0) return rc;
    if (mode == RST_MODE_CTX) {
      rst_build_ctx(h, rst_info(s, h)->entry);
      rst_ctx_start(1u << h);
    }
    hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(h), run);
  }
  rc = hrc_wait_state(h, RST_STATE_IDLE);
  if (rc != 0) return rc;
  if (mode == RST_MODE_CTX) {
    rc = rst_ctq_wait();
    if (rc != 0) return rc;
  }
  return rst_check_flags(h);
}

/* Waits for every hart to report with exactly starts[h] starts, compares each result with
 * the zlib value and each context count with ctx[h]. */
static int rst_check_all(const struct top_sys *s, const uint32_t *starts, const uint32_t *ctx) {
  int bad = 0;
  for (uint32_t h = 0; h < s->nharts; h++) {
    uint32_t crc;
    struct rst_info *in = rst_info(s, h);
    int      rc = rst_wait_starts(s, h, starts[h]);
    if (rc == 0) rc = top_wait(s, h, &crc);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" crc32 ");
    con_hex(crc);
    con_puts(" starts ");
    con_hex(rst_starts(s, h));
    con_puts(" ctx ");
    con_hex(in->ctx_ok);
    if (crc != rst_expected[h]) {
      con_puts(" expected ");
      con_hex(rst_expected[h]);
      bad = TOP_ERR_RESULT;
    }
    if (rst_starts(s, h) != starts[h]) {
      con_puts(" STARTS");
      if (bad == 0) bad = RST_ERR_STARTS;
    }
    if (in->ctx_ok != ctx[h] || in->ctx_bad != 0u) {
      con_puts(" CTX");
      if (bad == 0) bad = RST_ERR_CTX;
    }
    con_putc('\n');
  }
  return bad;
}

#endif
