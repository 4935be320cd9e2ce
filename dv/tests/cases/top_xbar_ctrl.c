/* top_xbar, control-core part: a register target that never answers (peripheral crossbar
 * page, "Outstanding requests" and "Responses"; control-core page, "Access time-out").
 * The testbench stops clk_aon on request (XBAR_AON, tb_top_xbar.svh), so the watchdog's
 * register front end cannot finish an access. Expected values come from those pages and the
 * register map:
 *   - a watchdog read accepted by the crossbar times out after mtimeout cycles: load access
 *     fault (mcause 5, mtval the address), one ErrSrcPeriph record, uncorrectable, syndrome
 *     0xFF, requester {SrcCtrl, 0};
 *   - a second watchdog read waits in the crossbar (the watchdog still owes the control core a
 *     response) and times out before acceptance: the same fault and record;
 *   - meanwhile every other register block answers with its own values, and an offset in no
 *     block (0x0200_5000) is answered by the crossbar with err (load access fault, record with
 *     syndrome 0);
 *   - with clk_aon running again, the watchdog's late response is dropped by the core (no
 *     read returns the watchdog's value, no record), and the watchdog answers new accesses.
 * Rounds 0 and 1 run the whole sequence, each with one abandoned access. Rounds 2 to 9 repeat
 * only the abandoned access and the late response, with 0 to 7 extra instructions between the
 * clk_aon restart and the reads that follow, so that in some round the late response reaches
 * the crossbar in the same cycle as the response of another target (the testbench counts those
 * cycles and requires one).
 */
#include "top_err_lib.h"

#define XBAR_AON       0x40000050u  /* testbench: 1 stops clk_aon, 0 runs it */
#define XBAR_MTIMEOUT  200u         /* access time-out in cycles for this test */
#define XBAR_HOLE      (IDSCP_PERIPH_BASE + 0x5000u)
#define XBAR_WDT_VAL   0x00123457u  /* written into the watchdog's TIMEOUT */
#define XBAR_WDT_VAL2  0x000ABCDEu
#define XBAR_BURST     48u          /* reads of other blocks after clk_aon runs again */
#define XBAR_CAUSE_LD  5u
#define XBAR_SYN_TIMEOUT 0xFFu

#define XBAR_ROUNDS    10u          /* tb_top_xbar.svh expects as many abandoned accesses */

#define XBAR_RC_VALUE  30  /* a register read returned a wrong value */
#define XBAR_RC_FAULT  31  /* a fault missing, unexpected or wrong */
#define XBAR_RC_CSR    32  /* mtimeout not written */

#define WDT(off) (IDSCP_WDT_BASE + (off))

static struct top_sys xbar_sys;

static void xbar_set_mtimeout(uint32_t v) {
  __asm__ volatile("csrw 0x7c2, %0" : : "r"(v));
}

static uint32_t xbar_get_mtimeout(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, 0x7c2" : "=r"(v));
  return v;
}

static int xbar_expect(const char *what, uint32_t got, uint32_t exp) {
  if (got != exp) {
    err_fail(what, got, exp);
    return XBAR_RC_VALUE;
  }
  return 0;
}

/* A load of addr that must fault: mcause 5 and mtval addr, exactly one trap. */
static int xbar_faulting_read(uint32_t addr) {
  uint32_t n = err_trap_count;
  (void)err_lw(addr);
  if (err_trap_count != n + 1u || err_trap_cause != XBAR_CAUSE_LD || err_trap_tval != addr) {
    err_fail("fault count", err_trap_count - n, 1);
    err_fail("mcause", err_trap_cause, XBAR_CAUSE_LD);
    err_fail("mtval", err_trap_tval, addr);
    return XBAR_RC_FAULT;
  }
  return 0;
}

/* Exactly one record, ErrSrcPeriph of the control core at addr with syndrome syn; then the
 * banks are freed again. */
static int xbar_check_record(uint32_t addr, uint32_t syn) {
  int b = emu_find(SRC_PERIPH, 64u);
  int rc = emu_check(b, SRC_PERIPH, SEV_UNCORR, 0, addr, syn, KIND_CTRL, 0);
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  emu_reset_state(err_nbanks);
  return emu_check_n(ANY, 0);
}

/* Every block but the watchdog, each with a value it alone returns. */
static int xbar_other_blocks(uint32_t round) {
  int rc;
  uint32_t ctq_addr = 0x00100400u + 4u * round;
  uint32_t prio = 1u + (round & 3u) + ((round & 8u) ? 2u : 0u);  /* 3-bit field, nonzero */
  rc = xbar_expect("SYSCTRL_ID", sysctrl_rd(IDSCP_SYSCTRL_ID_OFFSET), IDSCP_SYSCTRL_ID_RESET);
  if (rc != 0) return rc;
  rc = xbar_expect("SYSCTRL_CONFIG", sysctrl_rd(IDSCP_SYSCTRL_CONFIG_OFFSET), xbar_sys.config);
  if (rc != 0) return rc;
  rc = xbar_expect("HART_CTRL[0]", top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0)),
                   IDSCP_HRC_HART_CTRL_RESET);
  if (rc != 0) return rc;
  top_wr32(IDSCP_CTQ_BASE + IDSCP_CTQ_SRC_ADDR_OFFSET, ctq_addr);
  rc = xbar_expect("CTQ_SRC_ADDR", top_rd32(IDSCP_CTQ_BASE + IDSCP_CTQ_SRC_ADDR_OFFSET),
                   ctq_addr);
  if (rc != 0) return rc;
  emu_wr(IDSCP_EMU_CORR_THRESH_OFFSET(1), 0x0300u + round);
  rc = xbar_expect("CORR_THRESH[1]", emu_rd(IDSCP_EMU_CORR_THRESH_OFFSET(1)), 0x0300u + round);
  if (rc != 0) return rc;
  top_wr32(IDSCP_INTC_BASE + IDSCP_INTC_PRIORITY_OFFSET(1), prio);
  rc = xbar_expect("PRIORITY[1]", top_rd32(IDSCP_INTC_BASE + IDSCP_INTC_PRIORITY_OFFSET(1)),
                   prio);
  return rc;
}

/* k & 7 extra single-cycle instructions (a jump into a run of nops). */
static void xbar_delay(uint32_t k) {
  switch (k & 7u) {
    case 7: __asm__ volatile("nop");  /* fall through */
    case 6: __asm__ volatile("nop");  /* fall through */
    case 5: __asm__ volatile("nop");  /* fall through */
    case 4: __asm__ volatile("nop");  /* fall through */
    case 3: __asm__ volatile("nop");  /* fall through */
    case 2: __asm__ volatile("nop");  /* fall through */
    case 1: __asm__ volatile("nop");  /* fall through */
    default: break;
  }
}

/* One round: the abandoned access, the waiting one, the other blocks, the hole, then clk_aon
 * again and the watchdog's late response dropped. */
static int xbar_round(uint32_t round, uint32_t abandoned, uint32_t waiting, uint32_t wdt_val) {
  int rc;
  uint32_t traps = err_trap_count;
  uint32_t full = waiting != 0u;
  con_puts("top_xbar: round ");
  con_hex(round);
  con_putc('\n');
  top_wr32(XBAR_AON, 1u);
  /* The testbench stops the clock within one clk_aon period of the store's retirement. */
  for (uint32_t i = 0; i < 8u; i++) {
    rc = xbar_expect("SYSCTRL_ID", sysctrl_rd(IDSCP_SYSCTRL_ID_OFFSET), IDSCP_SYSCTRL_ID_RESET);
    if (rc != 0) return rc;
  }
  rc = xbar_faulting_read(abandoned);
  if (rc != 0) return rc;
  rc = xbar_check_record(abandoned, XBAR_SYN_TIMEOUT);
  if (rc != 0) return rc;
  if (full) {
    rc = xbar_faulting_read(waiting);
    if (rc != 0) return rc;
    rc = xbar_check_record(waiting, XBAR_SYN_TIMEOUT);
    if (rc != 0) return rc;
    rc = xbar_other_blocks(round);
    if (rc != 0) return rc;
    rc = xbar_faulting_read(XBAR_HOLE);
    if (rc != 0) return rc;
    rc = xbar_check_record(XBAR_HOLE, 0);
    if (rc != 0) return rc;
    rc = xbar_other_blocks(round + 8u);
    if (rc != 0) return rc;
  }
  top_wr32(XBAR_AON, 0u);
  xbar_delay(round);
  /* The watchdog's late response arrives during these reads; none of them may see it. */
  for (uint32_t i = 0; i < XBAR_BURST; i++) {
    rc = xbar_expect("SYSCTRL_ID", sysctrl_rd(IDSCP_SYSCTRL_ID_OFFSET), IDSCP_SYSCTRL_ID_RESET);
    if (rc != 0) return rc;
    rc = xbar_expect("HART_CTRL[0]", top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0)),
                     IDSCP_HRC_HART_CTRL_RESET);
    if (rc != 0) return rc;
  }
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(WDT(IDSCP_WDT_TIMEOUT_OFFSET)), wdt_val);
  if (rc != 0) return rc;
  rc = xbar_expect("WDT_SECOND_STAGE", top_rd32(WDT(IDSCP_WDT_SECOND_STAGE_OFFSET)),
                   IDSCP_WDT_SECOND_STAGE_RESET);
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;
  if (err_trap_count != traps + (full ? 3u : 1u)) {
    err_fail("traps in the round", err_trap_count - traps, full ? 3u : 1u);
    return XBAR_RC_FAULT;
  }
  return 0;
}

int main(void) {
  int rc;
  err_trap_install();
  con_puts("top_xbar: control core running\n");
  rc = top_probe(&xbar_sys);
  if (rc != 0) return rc;
  emu_reset_state((xbar_sys.nharts == 4) ? 8u : 2u);
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;
  xbar_set_mtimeout(XBAR_MTIMEOUT);
  if (xbar_get_mtimeout() != XBAR_MTIMEOUT) {
    err_fail("mtimeout", xbar_get_mtimeout(), XBAR_MTIMEOUT);
    return XBAR_RC_CSR;
  }
  /* The watchdog answers normally before its clock stops. */
  top_wr32(WDT(IDSCP_WDT_TIMEOUT_OFFSET), XBAR_WDT_VAL);
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(WDT(IDSCP_WDT_TIMEOUT_OFFSET)), XBAR_WDT_VAL);
  if (rc != 0) return rc;
  rc = xbar_round(0, WDT(IDSCP_WDT_TIMEOUT_OFFSET), WDT(IDSCP_WDT_SECOND_STAGE_OFFSET),
                  XBAR_WDT_VAL);
  if (rc != 0) return rc;
  rc = xbar_round(1, WDT(IDSCP_WDT_COUNT_OFFSET), WDT(IDSCP_WDT_TIMEOUT_OFFSET), XBAR_WDT_VAL);
  if (rc != 0) return rc;
  for (uint32_t r = 2; r < XBAR_ROUNDS; r++) {
    rc = xbar_round(r, WDT(IDSCP_WDT_STATUS_OFFSET), 0u, XBAR_WDT_VAL);
    if (rc != 0) return rc;
  }
  /* The watchdog answers writes and reads again. */
  top_wr32(WDT(IDSCP_WDT_TIMEOUT_OFFSET), XBAR_WDT_VAL2);
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(WDT(IDSCP_WDT_TIMEOUT_OFFSET)), XBAR_WDT_VAL2);
  if (rc != 0) return rc;
  if (err_trap_count != 6u + (XBAR_ROUNDS - 2u)) {
    err_fail("traps", err_trap_count, 6u + (XBAR_ROUNDS - 2u));
    return XBAR_RC_FAULT;
  }
  con_puts("top_xbar: all checks passed\n");
  return 0;
}
