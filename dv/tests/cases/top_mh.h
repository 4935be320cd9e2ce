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
#endif
#endif
