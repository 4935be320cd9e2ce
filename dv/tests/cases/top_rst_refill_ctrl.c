/* top_rst_refill, control-core part: the corner case "a hart restart while its refill is
 * filling a way another hart is hitting", aimed at each cache. Every hart runs RR_PASSES passes
 * of the CRC32 with a heartbeat (top_rst_cmp.c). First for each hart h and the instruction
 * cache, then, once hart 0 is in its CRC32 passes (its table built, its loads hitting the data
 * cache), for each hart h other than hart 0 and the data cache, one trial:
 *   1. the cache is invalidated (system control ICACHE_CTRL or DCACHE_CTRL: INV, then BUSY
 *      polled clear) and the harts run on for RR_SETTLE loop iterations, so that the other
 *      harts hit lines of their loops again;
 *   2. RR_ARM (testbench device, tb_top_refill_rst.svh) names h and the cache, and hart h is
 *      restarted (RESTART): it starts again at its image entry, whose first line (instruction
 *      cache) or whose first load, of __bss_done (data cache), no hart has read since the
 *      invalidation, so that its first refill in that cache comes at once. The testbench holds
 *      that refill's R burst after its first beat (the other bursts go on) and raises
 *      interrupt source RR_IRQ_SRC;
 *   3. once PENDING_LO shows the source, and RR_HOLD_WAIT loop iterations later, in which the
 *      other harts run on, hart h is held in reset (HART_CTRL.RST: its cancel rises at once,
 *      with no quiesce phase; the hart run controller page) while its refill is filling the
 *      victim way; the testbench ends the hold after the cancel, and the rest of the burst
 *      arrives for the orphaned refill;
 *   4. RESTART of the hart held in reset: the reset phase, then the release at the entry with
 *      neither time-out flag (an orphaned refill counts as idle: the instruction cache and
 *      load-store unit pages, "Hart cancel").
 * Hart 0 clears bss and reads its first data after its start count, so it has no data-cache
 * trial. A trial counts one start: the first release does not get past its held refill.
 * Hart 0's passes are found from its heartbeats (watchdog STATUS.BEAT, cleared by writing 1):
 * one comes at its start, the next after its table and buffer are built, before the passes,
 * and then one every RST_CHUNK bytes; two flags seen after its start count mean its passes
 * have begun. At the end every hart's CRC32 is compared with the zlib value and its start count
 * with the number of its starts; the testbench requires every arming to be held and ended by
 * the hart's cancel, and the corner case in both caches; the retirement comparison checks every
 * record against the reference model.
 */
#include "top_rst_lib.h"

#define RR_ARM        0x40000090u  /* testbench: bits 1:0 hart, bit 8 instruction cache */
#define RR_ARM_IC     0x100u
#define RR_IRQ_SRC    5u           /* tb_top_refill_rst.svh: RrIrqSrc */
#define RR_PASSES     4u
#define RR_SETTLE     300u
#define RR_POLLS      4000u
#define RR_HOLD_WAIT  60u

#define RR_ERR_INV    40  /* a cache invalidation stayed busy */
#define RR_ERR_HOLD   41  /* the testbench's source did not rise */
#define RR_ERR_BEAT   42  /* hart 0's passes did not begin */
#define RR_BEAT_POLLS 100000u

static int rr_invalidate(uint32_t icache) {
  uint32_t off = icache ? IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET : IDSCP_SYSCTRL_DCACHE_CTRL_OFFSET;
  uint32_t busy = icache ? IDSCP_SYSCTRL_ICACHE_CTRL_BUSY_MASK : IDSCP_SYSCTRL_DCACHE_CTRL_BUSY_MASK;
  sysctrl_wr(off, icache ? IDSCP_SYSCTRL_ICACHE_CTRL_INV_MASK : IDSCP_SYSCTRL_DCACHE_CTRL_INV_MASK);
  for (uint32_t i = 0; i < RR_POLLS; i++) {
    if ((sysctrl_rd(off) & busy) == 0u) return 0;
  }
  con_puts("invalidation busy\n");
  return RR_ERR_INV;
}

/* Waits until hart h, whose latest start is counted, is in its CRC32 passes. */
static int rr_wait_passes(uint32_t h) {
  const uint32_t beat = 1u << (IDSCP_WDT_STATUS_BEAT_SHIFT + h);
  uint32_t seen = 0;
  top_wr32(IDSCP_WDT_BASE + IDSCP_WDT_STATUS_OFFSET, beat);
  for (uint32_t i = 0; i < RR_BEAT_POLLS && seen < 2u; i++) {
    if ((top_rd32(IDSCP_WDT_BASE + IDSCP_WDT_STATUS_OFFSET) & beat) != 0u) {
      seen++;
      top_wr32(IDSCP_WDT_BASE + IDSCP_WDT_STATUS_OFFSET, beat);
    }
  }
  if (seen < 2u) {
    con_puts("no heartbeat\n");
    return RR_ERR_BEAT;
  }
  return 0;
}

static int rr_trial(const struct top_sys *s, uint32_t h, uint32_t icache) {
  const uint32_t run = IDSCP_HRC_HART_CTRL_FETCH_EN_MASK;
  const uint32_t rst = IDSCP_HRC_HART_CTRL_RST_MASK;
  int rc;
  con_puts(icache ? "instruction" : "data");
  con_puts("-cache trial, hart ");
  con_hex(h);
  con_putc('\n');
  rc = rr_invalidate(icache);
  if (rc != 0) return rc;
  for (volatile uint32_t i = 0; i < RR_SETTLE; i++) {
  }
  top_wr32(RR_ARM, h | (icache ? RR_ARM_IC : 0u));
  rc = rst_restart(s, h, RST_MODE_PLAIN);
  if (rc != 0) return rc;
  rc = RR_ERR_HOLD;
  for (uint32_t i = 0; i < RR_POLLS; i++) {
    if ((top_rd32(IDSCP_INTC_BASE + IDSCP_INTC_PENDING_LO_OFFSET) & (1u << RR_IRQ_SRC)) != 0u) {
      rc = 0;
      break;
    }
  }
  /* The refill stays held for RR_HOLD_WAIT iterations more, while the other harts run on. */
  for (volatile uint32_t i = 0; rc == 0 && i < RR_HOLD_WAIT; i++) {
  }
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(h), run | rst);
  if (rc != 0) {
    con_puts("no held refill\n");
    return rc;
  }
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(h), run | rst | IDSCP_HRC_HART_CTRL_RESTART_MASK);
  rc = hrc_wait_state(h, RST_STATE_IDLE);
  if (rc != 0) return rc;
  return rst_check_flags(h);
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  int            rc;
  con_puts("top_rst_refill: control core running\n");
  rc = rst_setup(&s, RR_PASSES, RST_NO_HANG, 1, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, starts[h]);
    if (rc != 0) return rc;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rr_trial(&s, h, 1u);
    if (rc != 0) return rc;
    starts[h]++;
  }
  rc = rst_wait_starts(&s, 0, starts[0]);
  if (rc == 0) rc = rr_wait_passes(0);
  if (rc != 0) return rc;
  for (uint32_t h = 1; h < s.nharts; h++) {
    rc = rr_trial(&s, h, 0u);
    if (rc != 0) return rc;
    starts[h]++;
  }
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_refill: all harts match\n");
  return 0;
}
