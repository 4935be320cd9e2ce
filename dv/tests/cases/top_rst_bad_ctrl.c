/* top_rst_bad, control-core part: restarts the hart run controller page names as corner
 * cases, under the other harts' CRC32 traffic, and the forbidden queue accesses of a compute
 * hart. Hart 0 is halted by the debug module (the testbench's APB agent, asked through
 * RST_DBG_HALT) and then restarted: the reset ends the halt and the hart runs from
 * HART_RESTART_PC. Hart 1 is put in reset with HART_CTRL.RST and restarted from there (no
 * quiesce phase; the release clears RST). Hart 0 then gets two RESTART writes with
 * RESTART_HOLD back to back (the second, in QUIESCE or RESET, is ignored without err, or in
 * HELD runs the reset phase again: one restart either way, and the hart stays held whatever
 * the sequence's length, which a pair without RESTART_HOLD would race: a sequence shorter than
 * the gap between the writes lets the second start a new one), and a RESTART while HELD (the
 * reset phase again) before its release. The last hart tries a push and a CONFIG
 * write to the queue at every start: both must take a store access fault. Every register
 * access here must be answered without err (an err would trap and end the test). At the end
 * every hart's CRC32 and start count are checked.
 */
#include "top_rst_lib.h"

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  const uint32_t run = IDSCP_HRC_HART_CTRL_FETCH_EN_MASK;
  const uint32_t restart = IDSCP_HRC_HART_CTRL_RESTART_MASK;
  const uint32_t hold = IDSCP_HRC_HART_CTRL_RESTART_HOLD_MASK;
  uint32_t       last;
  uint32_t       i;
  int            rc;
  con_puts("top_rst_bad: control core running\n");
  rc = rst_setup(&s, 3, RST_NO_HANG, 0, 0, 0, 0);
  if (rc != 0) return rc;
  last = s.nharts - 1u;
  ((struct rst_args *)TOP_ARGS)->fault_hart = last;
  if (((volatile struct rst_args *)TOP_ARGS)->fault_hart != last) return TOP_ERR_ARGS;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, 1);
    if (rc != 0) return rc;
  }

  /* Restart of a hart in debug halt. */
  top_wr32(RST_DBG_HALT, 0);
  for (i = 0; i < 4000u; i++) {
    if (hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(0)) & IDSCP_HRC_HART_STATUS_HALTED_MASK) break;
  }
  if (i == 4000u) {
    con_puts("hart 0 did not halt\n");
    return RST_ERR_SEQ;
  }
  con_puts("hart 0 halted by the debug module: restart\n");
  rc = rst_restart(&s, 0, RST_MODE_PLAIN);
  if (rc != 0) return rc;
  starts[0]++;
  rc = rst_wait_starts(&s, 0, starts[0]);
  if (rc != 0) return rc;
  if (hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(0)) & IDSCP_HRC_HART_STATUS_HALTED_MASK) {
    return RST_ERR_SEQ;
  }

  /* Restart of a hart held in reset: RST = 1 first, then RESTART with RST still 1. */
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(1), IDSCP_HRC_HART_CTRL_RST_MASK | run);
  hrc_wr(IDSCP_HRC_HART_RESTART_PC_OFFSET(1), TOP_CMP_ENTRY);
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(1), IDSCP_HRC_HART_CTRL_RST_MASK | run | restart);
  rc = hrc_wait_state(1, RST_STATE_IDLE);
  if (rc != 0) return rc;
  if (hrc_rd(IDSCP_HRC_HART_CTRL_OFFSET(1)) != run) {
    con_puts("hart 1 HART_CTRL after the release ");
    con_hex(hrc_rd(IDSCP_HRC_HART_CTRL_OFFSET(1)));
    con_putc('\n');
    return RST_ERR_SEQ;
  }
  rc = rst_check_flags(1);
  if (rc != 0) return rc;
  starts[1]++;
  con_puts("hart 1 restarted from reset\n");
  rc = rst_wait_starts(&s, 1, starts[1]);
  if (rc != 0) return rc;

  /* Two restarts back to back: one restart, the hart held until HOLD clears. */
  hrc_wr(IDSCP_HRC_HART_RESTART_PC_OFFSET(0), TOP_CMP_ENTRY);
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart | hold);
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart | hold);
  rc = hrc_wait_state(0, RST_STATE_HELD);
  if (rc != 0) return rc;
  if (rst_starts(&s, 0) != starts[0]) return RST_ERR_STARTS;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run);
  rc = hrc_wait_state(0, RST_STATE_IDLE);
  if (rc != 0) return rc;
  starts[0]++;
  rc = rst_wait_starts(&s, 0, starts[0]);
  if (rc != 0) return rc;
  /* A RESTART while HELD runs the reset phase again; the hart stays held until HOLD clears. */
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart | hold);
  rc = hrc_wait_state(0, RST_STATE_HELD);
  if (rc != 0) return rc;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart | hold);
  rc = hrc_wait_state(0, RST_STATE_HELD);
  if (rc != 0) return rc;
  if (rst_starts(&s, 0) != starts[0]) return RST_ERR_STARTS;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run);
  rc = hrc_wait_state(0, RST_STATE_IDLE);
  if (rc != 0) return rc;
  starts[0]++;
  con_puts("back-to-back restarts of hart 0 done\n");

  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  if (rst_info(&s, last)->faults != 2u) {
    con_puts("queue access faults ");
    con_hex(rst_info(&s, last)->faults);
    con_putc('\n');
    return RST_ERR_FAULT;
  }
  con_puts("top_rst_bad: all harts match\n");
  return 0;
}
