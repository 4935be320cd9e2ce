/* Idaho-SCP whole-complex programs of the multi-hart directed tests (top_one_irq,
 * top_hart_ctl): the per-hart log shared by the control-core part, the compute part and the
 * testbench (dv/tb/top/tb_top_mh.svh), on top of top_common.h.
 *
 * Logs: one struct mh_log per compute hart, MH_LOG_OFF bytes past the mailboxes (DTCM,
 * outside the control core's private window). Mailbox pad[0] is the hart's start count
 * (incremented at every start, after done is cleared). The compute harts run the per-hart
 * kernels of top_cmp_kernels.h and count their kernel units in progress.
 */
#ifndef TOP_MH_H
#define TOP_MH_H

#include "top_common.h"

#define MH_LOG_OFF      0x100u
#define MH_IRQ_AT       40u   /* top_one_irq: units of the target hart before the raise */
#define MH_TOGGLE_AT    20u   /* top_hart_ctl: units of the paused hart before the pauses */
#define MH_RESET_AT     30u   /* top_hart_ctl: units of the reset hart before its reset */
#define MH_FENCEI_HART  1u    /* top_hart_ctl: the hart that rewrites code and runs it */
#define MH_FENCEI_ROUNDS 3u

#define MH_ERR_RESULT   30  /* a kernel result is wrong */
#define MH_ERR_IRQ      31  /* interrupt counts wrong */
#define MH_ERR_PAUSE    32  /* a paused hart made progress */
#define MH_ERR_STARTS   33  /* a start count is wrong */
#define MH_ERR_FENCEI   34  /* the rewritten code did not run as written */
#define MH_ERR_WAIT     35  /* a hart did not reach the expected progress */

#ifndef __ASSEMBLER__
#include <stdint.h>

struct mh_log {
  volatile uint32_t ready;     /* interrupts enabled, kernel started */
  volatile uint32_t progress;  /* kernel units done since the hart's latest start */
  volatile uint32_t msi;       /* software interrupts taken */
  volatile uint32_t other;     /* last unexpected mcause, 0 if none */
  volatile uint32_t fencei;    /* rounds of rewritten code that returned the written value */
  volatile uint32_t pad[3];
};

static inline struct mh_log *mh_log_of(uint32_t mbox, uint32_t h) {
  return (struct mh_log *)(mbox + MH_LOG_OFF) + h;
}

#ifdef TOP_CTRL_LIB_H
/* Control-core side, shared by the two tests' control-core parts (which include
 * top_ctrl_lib.h first): the start with cleared logs and start counts, the wait for a hart's
 * progress, and the collection and check of one hart's kernel result. */
#include "top_expected.h"

static const uint32_t mh_expected[4] = {
  TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
};

/* Probes the configuration, clears every log and start count before any hart is released,
 * then releases the harts. */
static int mh_start(struct top_sys *s) {
  int rc = top_probe(s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s->nharts; h++) {
    struct mh_log *lg = mh_log_of(s->mbox, h);
    ((struct top_mbox *)s->mbox + h)->pad[0] = 0;
    lg->ready = 0;
    lg->progress = 0;
    lg->msi = 0;
    lg->other = 0;
    lg->fencei = 0;
  }
  return top_start(s, 0, 0);
}

/* Waits until hart h has done n kernel units since its latest start. */
static int mh_wait_progress(const struct top_sys *s, uint32_t h, uint32_t n) {
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (mh_log_of(s->mbox, h)->progress >= n) return 0;
  }
  return MH_ERR_WAIT;
}

/* Waits for hart h's result, prints "hart <h> result <r>" (the caller ends the line) and
 * checks it against top_expected.py: MH_ERR_RESULT for a wrong result, the wait's error (and
 * nothing printed) for a hart that did not report. */
static int mh_result(const struct top_sys *s, uint32_t h) {
  uint32_t r;
  int      rc = top_wait(s, h, &r);
  if (rc != 0) return rc;
  con_puts("hart ");
  con_hex(h);
  con_puts(" result ");
  con_hex(r);
  return (r == mh_expected[h]) ? 0 : MH_ERR_RESULT;
}
#endif
#endif
#endif
