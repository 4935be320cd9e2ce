/* top_xbar, control-core part: a register target that answers late, within what the
 * specification allows (peripheral crossbar page, "Outstanding requests" and "Responses";
 * control-core page, "Access time-out"; watchdog page, "Behaviour across an always-on reset").
 * Before each abandoned watchdog read the program asks the testbench for a pause of clk_aon
 * (XBAR_PAUSE, tb_top_xbar.svh): the watchdog then answers that read some 45 to 60 core cycles
 * after its acceptance, within its own 64-cycle bound and without err, while the read runs
 * with mtimeout = XBAR_MT_SHORT. In some rounds a watchdog write goes first, with a pause
 * after its answer, so that the read also waits in the crossbar's slot until the watchdog's
 * request handshake is idle again (within the same bound).
 * Each round is one sequence of register reads in straight-line assembly with its own trap
 * handler (eleven instructions), so that the accesses after the abandoned one reach the
 * crossbar while the late answer is still owed. Expected values come from those pages and the
 * register map:
 *   - the watchdog read times out after acceptance: load access fault (mcause 5, mtval the
 *     address), the destination register unchanged, one ErrSrcPeriph record, uncorrectable,
 *     syndrome 0xFF, requester {SrcCtrl, 0};
 *   - "others" rounds: reads of the other blocks follow, with another tag, while the watchdog's
 *     answer is owed, and return their own values; in two of them an interrupt-controller
 *     CLAIM read (nothing pending: it changes nothing) is abandoned too, so that two tags are
 *     owed at once and the next access takes a third;
 *   - "wait" rounds: the next watchdog read (SECOND_STAGE) follows with mtimeout restored; it
 *     waits in the crossbar until the late answer has come and returns its own value;
 *   - "request-phase" rounds: the next watchdog read follows with mtimeout still short; it
 *     waits in the crossbar and times out before acceptance (the same fault and record); other
 *     blocks follow as in "others"; then an offset in no block (0x0200_5000) is answered by the
 *     crossbar with err (a record with syndrome 0);
 *   - every round ends with watchdog reads answered normally and no record left.
 * The testbench checks the pause bound, the abandonment before each late answer, the waits,
 * the tags and that no retired access took a late response.
 */
#include "top_err_lib.h"

#define XBAR_PAUSE     0x40000070u  /* testbench: clk_aon periods left out at the next read */
#define XBAR_MT_LONG   200u         /* access time-out in cycles outside the short reads */
#define XBAR_MT_SHORT  2u           /* shorter than a watchdog access and a CLAIM read */
#define XBAR_HOLE      (IDSCP_PERIPH_BASE + 0x5000u)
#define XBAR_CLAIM     (IDSCP_INTC_BASE + IDSCP_INTC_CLAIM_OFFSET(0))
#define XBAR_SYS_ID    (IDSCP_SYSCTRL_BASE + IDSCP_SYSCTRL_ID_OFFSET)
#define XBAR_HRC_CTRL  (IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0))
#define XBAR_CTQ_SRC   (IDSCP_CTQ_BASE + IDSCP_CTQ_SRC_ADDR_OFFSET)
#define XBAR_EMU_THR   (IDSCP_EMU_BASE + IDSCP_EMU_CORR_THRESH_OFFSET(1))
#define XBAR_INTC_PRIO (IDSCP_INTC_BASE + IDSCP_INTC_PRIORITY_OFFSET(1))
#define XBAR_WDT_TMO   (IDSCP_WDT_BASE + IDSCP_WDT_TIMEOUT_OFFSET)
#define XBAR_WDT_2ND   (IDSCP_WDT_BASE + IDSCP_WDT_SECOND_STAGE_OFFSET)
#define XBAR_WDT_WIN   (IDSCP_WDT_BASE + IDSCP_WDT_WINDOW_OFFSET)
#define XBAR_WDT_VAL   0x00123457u  /* written into the watchdog's TIMEOUT */
#define XBAR_WDT_VAL2  0x000ABCDEu  /* written into SECOND_STAGE */
#define XBAR_WDT_VAL3  0x00C0FFEEu  /* written into TIMEOUT at the end */
#define XBAR_SENTINEL  0x5EA1C0DEu  /* a faulting load leaves it in its destination */
#define XBAR_CAUSE_LD  5u
#define XBAR_SYN_TIMEOUT 0xFFu
#define XBAR_MAX_READS 14u
#define XBAR_MAX_TRAPS 6u

#define XBAR_ROUNDS    26u          /* tb_top_xbar.svh expects as many paused reads */

#define XBAR_RC_VALUE  30  /* a register read returned a wrong value */
#define XBAR_RC_FAULT  31  /* a fault missing, unexpected or wrong */
#define XBAR_RC_CSR    32  /* mtimeout not written */

enum xbar_kind { XBAR_OTHERS, XBAR_WAIT, XBAR_REQ_PHASE };

/* One round: its kind, the pause of the abandoned read in clk_aon periods, a watchdog write
 * before the read with the pause of its request handshake's return (0: no write; with one,
 * the read waits in the crossbar's slot before the watchdog accepts it), whether a CLAIM read
 * is abandoned as well, and instructions added after the last short read (0 to 15). The
 * first XBAR_MIXED rounds mix the kinds; the rest are "others" rounds that step the delay by
 * one instruction each, so that the late answer meets the other reads' responses at every
 * offset of their period (the testbench requires one cycle with two arrivals). The testbench
 * expects 3 "wait" rounds, 3 "request-phase" rounds, 25 written rounds and 2 CLAIM reads
 * (tb_top_xbar.svh). Every "wait" round has a watchdog write: the abandoned read then waits
 * in the crossbar's slot before the watchdog takes it, so that its late answer comes some 15
 * cycles after the next read has reached the crossbar. Without the write the trap path (about
 * 56 cycles from the abandonment to the next read) and the late answer (56 to 60 cycles, by
 * the phase of clk_aon) end within a cycle or two of each other, and the next read need not
 * wait. */
struct xbar_round_cfg {
  uint8_t kind;  /* enum xbar_kind */
  uint8_t pause;
  uint8_t wr_pause;
  uint8_t claim;
};

#define XBAR_MIXED 10u

static const struct xbar_round_cfg xbar_rounds[XBAR_MIXED] = {
    {XBAR_OTHERS, 10u, 7u, 1u}, {XBAR_WAIT, 11u, 7u, 0u}, {XBAR_REQ_PHASE, 11u, 6u, 0u},
    {XBAR_OTHERS, 9u, 8u, 0u},  {XBAR_WAIT, 10u, 6u, 0u}, {XBAR_REQ_PHASE, 10u, 7u, 0u},
    {XBAR_OTHERS, 11u, 9u, 1u}, {XBAR_OTHERS, 8u, 0u, 0u}, {XBAR_WAIT, 11u, 9u, 0u},
    {XBAR_REQ_PHASE, 9u, 6u, 0u},
};
static const struct xbar_round_cfg xbar_sweep = {XBAR_OTHERS, 10u, 8u, 0u};

/* The reads of one sequence, in order. */
struct xbar_seq {
  uint32_t n;
  uint32_t addr[XBAR_MAX_READS];
};

/* One entry per trap of a sequence: the mtimeout to set for the next read (filled in before),
 * then mcause and mtval (written by the trap handler). */
struct xbar_trap_rec {
  uint32_t next_mtimeout;
  uint32_t cause;
  uint32_t tval;
  uint32_t resume;  /* where the handler goes on: into the nops before its mret */
};

static struct top_sys xbar_sys;
static struct xbar_seq xbar_seq;
static uint32_t xbar_out[XBAR_MAX_READS];
static volatile struct xbar_trap_rec xbar_log[XBAR_MAX_TRAPS];

/* Trap handler of the sequences: sets mtimeout for the next read from the record at t2
 * (reserved by the sequence), records mcause and mtval there, sets mepc past the faulting
 * load (4 bytes: the sequence is assembled without compressed instructions), steps t2 and
 * goes on at the record's resume address, some nops before the mret. t0 is the sequence's
 * scratch register. No interrupt is enabled. The path from the time-out to the next read is
 * about 50 cycles plus the nops, shorter than the watchdog's late answer. */
#define XBAR_NOPS 16u

__asm__(
    "  .text\n"
    "  .align 6\n"
    ".option push\n"
    ".option norvc\n"
    "xbar_trap:\n"
    "  lw   t0, 0(t2)\n"
    "  csrw 0x7c2, t0\n"
    "  csrr t0, mcause\n"
    "  sw   t0, 4(t2)\n"
    "  csrr t0, mtval\n"
    "  sw   t0, 8(t2)\n"
    "  csrr t0, mepc\n"
    "  addi t0, t0, 4\n"
    "  csrw mepc, t0\n"
    "  lw   t0, 12(t2)\n"
    "  addi t2, t2, 16\n"
    "  jr   t0\n"
    "  .rept 16\n"  /* XBAR_NOPS */
    "  nop\n"
    "  .endr\n"
    "xbar_trap_mret:\n"
    "  mret\n"
    ".option pop\n");

static void xbar_set_mtimeout(uint32_t v) {
  __asm__ volatile("csrw 0x7c2, %0" : : "r"(v));
}

static uint32_t xbar_get_mtimeout(void) {
  uint32_t v;
  __asm__ volatile("csrr %0, 0x7c2" : "=r"(v));
  return v;
}

/* Runs xbar_seq with mtimeout = XBAR_MT_SHORT until the n_short-th trap (which resumes
 * delay nops later, delay < XBAR_NOPS): the optional
 * watchdog write (wr_addr nonzero, with the long time-out), then the reads into xbar_out in
 * straight-line code (entered n reads before its end, so that no branch separates them).
 * Returns the number of traps. */
#define XBAR_READ_BYTES 24u  /* six 4-byte instructions per read */

static uint32_t xbar_seq_run(uint32_t n_short, uint32_t delay, uint32_t wr_addr,
                             uint32_t wr_val) {
  extern char xbar_trap[];
  extern char xbar_trap_mret[];
  extern char err_trap[];
  register uint32_t logp __asm__("t2") = (uint32_t)xbar_log;
  const uint32_t *a = xbar_seq.addr;
  uint32_t *o = xbar_out;
  uint32_t back = xbar_seq.n * XBAR_READ_BYTES;
  uint32_t sent = XBAR_SENTINEL;
  if (delay >= XBAR_NOPS) delay = XBAR_NOPS - 1u;
  for (uint32_t k = 0; k < XBAR_MAX_TRAPS; k++) {
    xbar_log[k].next_mtimeout = (k + 1u < n_short) ? XBAR_MT_SHORT : XBAR_MT_LONG;
    xbar_log[k].cause = 0;
    xbar_log[k].tval = 0;
    xbar_log[k].resume = (uint32_t)xbar_trap_mret - ((k + 1u == n_short) ? 4u * delay : 0u);
  }
  __asm__ volatile("csrw mtvec, %0" : : "r"(xbar_trap));
  __asm__ volatile(
      ".option push\n"
      ".option norvc\n"
      "  beqz %[wa], 1f\n"
      "  sw   %[wv], 0(%[wa])\n"
      "1:\n"
      "  la   t0, 9f\n"
      "  sub  t0, t0, %[back]\n"
      "  li   t1, %[st]\n"
      "  csrw 0x7c2, t1\n"
      "  jr   t0\n"
      "  .rept %[max]\n"
      "  lw   t0, 0(%[a])\n"
      "  mv   t1, %[sent]\n"
      "  lw   t1, 0(t0)\n"
      "  sw   t1, 0(%[o])\n"
      "  addi %[a], %[a], 4\n"
      "  addi %[o], %[o], 4\n"
      "  .endr\n"
      "9:\n"
      "  li   t0, %[lt]\n"
      "  csrw 0x7c2, t0\n"
      ".option pop\n"
      : [a] "+r"(a), [o] "+r"(o), "+r"(logp)
      : [back] "r"(back), [sent] "r"(sent), [wa] "r"(wr_addr), [wv] "r"(wr_val),
        [st] "i"(XBAR_MT_SHORT), [lt] "i"(XBAR_MT_LONG), [max] "i"(XBAR_MAX_READS)
      : "t0", "t1", "memory");
  __asm__ volatile("csrw mtvec, %0" : : "r"(err_trap));
  return (logp - (uint32_t)xbar_log) / (uint32_t)sizeof(struct xbar_trap_rec);
}

static int xbar_expect(const char *what, uint32_t got, uint32_t exp) {
  if (got != exp) {
    err_fail(what, got, exp);
    return XBAR_RC_VALUE;
  }
  return 0;
}

/* Values of the registers the sequences read, from the register map and what this program
 * wrote (round r). */
static uint32_t xbar_ctq_val(uint32_t r) { return 0x00100400u + 4u * r; }
static uint32_t xbar_thr_val(uint32_t r) { return 0x0300u + r; }
static uint32_t xbar_prio_val(uint32_t r) { return 1u + (r % 7u); }  /* 3-bit, nonzero */

static uint32_t xbar_value(uint32_t addr, uint32_t r) {
  switch (addr) {
    case XBAR_SYS_ID: return IDSCP_SYSCTRL_ID_RESET;
    case XBAR_HRC_CTRL: return IDSCP_HRC_HART_CTRL_RESET;
    case XBAR_CTQ_SRC: return xbar_ctq_val(r);
    case XBAR_EMU_THR: return xbar_thr_val(r);
    case XBAR_INTC_PRIO: return xbar_prio_val(r);
    case XBAR_WDT_TMO: return XBAR_WDT_VAL;
    case XBAR_WDT_2ND: return XBAR_WDT_VAL2;
    case XBAR_WDT_WIN: return IDSCP_WDT_WINDOW_RESET;
    default: return ~XBAR_SENTINEL;
  }
}

/* A load of addr that must fault under the standard trap recorder: mcause 5, mtval addr. */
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

/* Exactly n records, each ErrSrcPeriph of the control core at addr[i] with syndrome syn[i];
 * then the banks are freed again. */
static int xbar_check_records(const uint32_t *addr, const uint32_t *syn, uint32_t n) {
  int rc;
  for (uint32_t i = 0; i < n; i++) {
    int b = -1;
    for (uint32_t p = 0; p < 64u && b < 0; p++) {
      for (uint32_t k = 0; k < err_nbanks; k++) {
        uint32_t s = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(k));
        if ((s & IDSCP_EMU_REC_SOURCE_VALID_MASK) != 0 &&
            (s & IDSCP_EMU_REC_SOURCE_SRC_MASK) == SRC_PERIPH &&
            emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET(k)) == addr[i]) {
          b = (int)k;
          break;
        }
      }
    }
    if (b < 0) err_fail("record at", 0xFFFFFFFFu, addr[i]);
    rc = emu_check(b, SRC_PERIPH, SEV_UNCORR, 0, addr[i], syn[i], KIND_CTRL, 0);
    if (rc != 0) return rc;
  }
  rc = emu_check_n(ANY, n);
  if (rc != 0) return rc;
  emu_reset_state(err_nbanks);
  return emu_check_n(ANY, 0);
}

/* Writes the values the other blocks return in round r. */
static void xbar_set_values(uint32_t r) {
  top_wr32(XBAR_CTQ_SRC, xbar_ctq_val(r));
  top_wr32(XBAR_EMU_THR, xbar_thr_val(r));
  top_wr32(XBAR_INTC_PRIO, xbar_prio_val(r));
}

/* Appends the reads of the other blocks: pairs of system control and hart run controller
 * reads, during which the late answer arrives, then the three written values. */
static void xbar_add_others(uint32_t pairs) {
  struct xbar_seq *s = &xbar_seq;
  for (uint32_t i = 0; i < pairs; i++) {
    s->addr[s->n++] = XBAR_SYS_ID;
    s->addr[s->n++] = XBAR_HRC_CTRL;
  }
  s->addr[s->n++] = XBAR_CTQ_SRC;
  s->addr[s->n++] = XBAR_EMU_THR;
  s->addr[s->n++] = XBAR_INTC_PRIO;
}

static int xbar_round(uint32_t round) {
  const struct xbar_round_cfg *c = (round < XBAR_MIXED) ? &xbar_rounds[round] : &xbar_sweep;
  uint32_t delay = (round < XBAR_MIXED) ? 0u : round - XBAR_MIXED;
  struct xbar_seq *s = &xbar_seq;
  /* The abandoned read: TIMEOUT, or WINDOW in odd rounds (both differ from SECOND_STAGE). */
  uint32_t abandoned = (round & 1u) ? XBAR_WDT_WIN : XBAR_WDT_TMO;
  uint32_t faults[XBAR_MAX_TRAPS];
  uint32_t syn[XBAR_MAX_TRAPS];
  uint32_t nfault = 0;
  uint32_t ntrap;
  uint32_t traps = err_trap_count;
  int rc;
  con_puts("top_xbar: round ");
  con_hex(round);
  con_putc('\n');
  xbar_set_values(round);
  s->n = 0;
  s->addr[s->n++] = abandoned;
  faults[nfault++] = abandoned;
  switch (c->kind) {
    case XBAR_OTHERS:
      if (c->claim) {
        s->addr[s->n++] = XBAR_CLAIM;
        faults[nfault++] = XBAR_CLAIM;
      }
      xbar_add_others(4u);
      break;
    case XBAR_WAIT:
      s->addr[s->n++] = XBAR_WDT_2ND;
      break;
    default:
      s->addr[s->n++] = XBAR_WDT_2ND;
      faults[nfault++] = XBAR_WDT_2ND;
      xbar_add_others(4u);
      break;
  }
  top_wr32(XBAR_PAUSE, ((uint32_t)c->wr_pause << 4) | c->pause);
  ntrap = xbar_seq_run(nfault, delay, c->wr_pause ? XBAR_WDT_2ND : 0u, XBAR_WDT_VAL2);
  /* The faults, in order, and every read's value: the faulting ones left the sentinel. */
  if (ntrap != nfault) {
    err_fail("traps", ntrap, nfault);
    return XBAR_RC_FAULT;
  }
  for (uint32_t k = 0; k < nfault; k++) {
    rc = xbar_expect("mcause", xbar_log[k].cause, XBAR_CAUSE_LD);
    if (rc != 0) return XBAR_RC_FAULT;
    rc = xbar_expect("mtval", xbar_log[k].tval, faults[k]);
    if (rc != 0) return XBAR_RC_FAULT;
    syn[k] = XBAR_SYN_TIMEOUT;
  }
  for (uint32_t i = 0; i < s->n; i++) {
    uint32_t exp = (i < nfault) ? XBAR_SENTINEL : xbar_value(s->addr[i], round);
    if (xbar_out[i] != exp) {
      con_hex(s->addr[i]);
      err_fail(" read", xbar_out[i], exp);
      return XBAR_RC_VALUE;
    }
  }
  rc = xbar_check_records(faults, syn, nfault);
  if (rc != 0) return rc;
  if (c->kind == XBAR_REQ_PHASE) {
    rc = xbar_faulting_read(XBAR_HOLE);
    if (rc != 0) return rc;
    faults[0] = XBAR_HOLE;
    syn[0] = 0u;
    rc = xbar_check_records(faults, syn, 1u);
    if (rc != 0) return rc;
  }
  /* The watchdog answers normally again. */
  rc = xbar_expect("WDT_SECOND_STAGE", top_rd32(XBAR_WDT_2ND), XBAR_WDT_VAL2);
  if (rc != 0) return rc;
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(XBAR_WDT_TMO), XBAR_WDT_VAL);
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;
  if (err_trap_count != traps + (c->kind == XBAR_REQ_PHASE ? 1u : 0u)) {
    err_fail("traps", err_trap_count - traps, 0);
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
  xbar_set_mtimeout(XBAR_MT_LONG);
  if (xbar_get_mtimeout() != XBAR_MT_LONG) {
    err_fail("mtimeout", xbar_get_mtimeout(), XBAR_MT_LONG);
    return XBAR_RC_CSR;
  }
  /* The watchdog answers normally before the first pause. */
  top_wr32(XBAR_WDT_TMO, XBAR_WDT_VAL);
  top_wr32(XBAR_WDT_2ND, XBAR_WDT_VAL2);
  rc = xbar_expect("WDT_WINDOW", top_rd32(XBAR_WDT_WIN), IDSCP_WDT_WINDOW_RESET);
  if (rc != 0) return rc;
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(XBAR_WDT_TMO), XBAR_WDT_VAL);
  if (rc != 0) return rc;
  for (uint32_t r = 0; r < XBAR_ROUNDS; r++) {
    rc = xbar_round(r);
    if (rc != 0) return rc;
  }
  /* The watchdog answers writes and reads again, and mtimeout is back at its long value. */
  top_wr32(XBAR_WDT_TMO, XBAR_WDT_VAL3);
  rc = xbar_expect("WDT_TIMEOUT", top_rd32(XBAR_WDT_TMO), XBAR_WDT_VAL3);
  if (rc != 0) return rc;
  if (xbar_get_mtimeout() != XBAR_MT_LONG) {
    err_fail("mtimeout", xbar_get_mtimeout(), XBAR_MT_LONG);
    return XBAR_RC_CSR;
  }
  con_puts("top_xbar: all checks passed\n");
  return 0;
}
