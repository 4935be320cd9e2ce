/* top_hart_ctl, control-core part: hart control during a run, through the hart run
 * controller's HART_CTRL (the hart run controller page, "Registers"), while every compute
 * hart runs its own kernel (top_hart_ctl_cmp.c):
 * - FETCH_EN of hart 0 is cleared three times for a while and set again: the hart's progress
 *   must not change while it is paused (read twice, some time after the clear), and the hart
 *   continues where it stopped;
 * - the last hart is reset (RST = 1, then RST = 0 with FETCH_EN = 1) after MH_RESET_AT units:
 *   it starts again at HART_BOOT_PC and runs its program from the start (start count 2);
 * - hart MH_FENCEI_HART rewrites code and runs it after FENCE.I (every round must return the
 *   value written).
 * Then every kernel result is checked against top_expected.py and the start counts (2 for the
 * reset hart, 1 for the others). The testbench checks the pauses and the restart from the
 * retirement records (tb_top_mh.svh); the retirement comparison follows the reset.
 */
#include "top_ctrl_lib.h"
#include "top_expected.h"
#include "top_mh.h"

#define SPIN_PAUSE 300u

static const uint32_t expected[4] = {
  TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
};

static void spin(uint32_t n) {
  for (volatile uint32_t i = 0; i < n; i++) {
  }
}

static int wait_progress(const struct top_sys *s, uint32_t h, uint32_t n) {
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (mh_log_of(s->mbox, h)->progress >= n) return 0;
  }
  return MH_ERR_WAIT;
}

static void hart_ctrl_wr(uint32_t h, uint32_t v) {
  top_wr32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(h), v);
}

int main(void) {
  struct top_sys s;
  uint32_t       r;
  int            rc;
  con_puts("top_hart_ctl: control core running\n");
  /* Logs and start counts are cleared before any hart is released. */
  rc = top_probe(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    struct mh_log *lg = mh_log_of(s.mbox, h);
    ((struct top_mbox *)s.mbox + h)->pad[0] = 0;
    lg->ready = 0;
    lg->progress = 0;
    lg->msi = 0;
    lg->other = 0;
    lg->fencei = 0;
  }
  rc = top_start(&s, 0, 0);
  if (rc != 0) return rc;
  r = s.nharts - 1u;
  /* Hart 0: three fetch pauses. */
  rc = wait_progress(&s, 0, MH_TOGGLE_AT);
  if (rc != 0) return rc;
  for (uint32_t k = 0; k < 3u; k++) {
    uint32_t p1;
    uint32_t p2;
    hart_ctrl_wr(0, 0);
    spin(SPIN_PAUSE);
    p1 = mh_log_of(s.mbox, 0)->progress;
    spin(SPIN_PAUSE);
    p2 = mh_log_of(s.mbox, 0)->progress;
    hart_ctrl_wr(0, IDSCP_HRC_HART_CTRL_FETCH_EN_MASK);
    if (p1 != p2) return MH_ERR_PAUSE;
    spin(SPIN_PAUSE / 4u);
  }
  con_puts("hart 0 paused three times\n");
  /* The last hart: reset and start again from HART_BOOT_PC. */
  rc = wait_progress(&s, r, MH_RESET_AT);
  if (rc != 0) return rc;
  hart_ctrl_wr(r, IDSCP_HRC_HART_CTRL_RST_MASK);
  spin(SPIN_PAUSE / 4u);
  hart_ctrl_wr(r, IDSCP_HRC_HART_CTRL_FETCH_EN_MASK);
  con_puts("hart ");
  con_hex(r);
  con_puts(" reset\n");
  for (uint32_t i = 0; i < TOP_POLL_LIMIT && ((struct top_mbox *)s.mbox + r)->pad[0] < 2u; i++) {
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    uint32_t res;
    uint32_t starts;
    rc = top_wait(&s, h, &res);
    if (rc != 0) return rc;
    starts = ((volatile struct top_mbox *)s.mbox + h)->pad[0];
    con_puts("hart ");
    con_hex(h);
    con_puts(" result ");
    con_hex(res);
    con_puts(" starts ");
    con_hex(starts);
    con_putc('\n');
    if (res != expected[h]) return MH_ERR_RESULT;
    if (starts != (h == r ? 2u : 1u)) return MH_ERR_STARTS;
    if (h == MH_FENCEI_HART && mh_log_of(s.mbox, h)->fencei != MH_FENCEI_ROUNDS) {
      return MH_ERR_FENCEI;
    }
  }
  con_puts("top_hart_ctl: pass\n");
  return 0;
}
