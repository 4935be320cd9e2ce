/* Idaho-SCP whole-complex error tests (top_err_*): control-core helpers for the error
 * management unit (injection, record search and checks, counters), a trap recorder that
 * skips the faulting instruction, and the testbench devices of dv/tb/top/tb_top_errors.svh.
 * Expected values come from the error management unit page ("Mapping of the architecture's
 * error table to records"), the TCM page ("ECC events", "Error injection") and the SECDED code
 * layout of the common cells page: an inverted check bit k gives the unit-vector syndrome
 * 1 << k, two inverted check bits the XOR of their unit vectors.
 */
#ifndef TOP_ERR_LIB_H
#define TOP_ERR_LIB_H

#include <stdint.h>
#include "top_ctrl_lib.h"
#include "top_err_common.h"

/* Testbench devices (control-core stores). */
#define ERR_SUB_ADDR  0x40000020u  /* address of the next subordinate write; bit 0: SLVERR due */
#define ERR_SUB_DATA  0x40000024u  /* data: the testbench performs the write, then replies */
#define ERR_POISON    0x40000028u  /* hart address: next read beat holding it has RUSER poison */
#define ERR_BENCH     0x4000002Cu  /* DTCM word: its next control-core read starts the bench */

/* Error sources, severities, requester kinds (idscp_pkg). */
#define SRC_ITCM    0u
#define SRC_DTCM    1u
#define SRC_DC_DATA 5u
#define SRC_RF      6u
#define SRC_VOTER   7u
#define SRC_BUSRD   10u
#define SRC_SUB     13u
#define SRC_SCRUB   14u
#define SRC_PERIPH  15u
#define SEV_CORR    0u
#define SEV_UNCORR  1u
#define KIND_CTRL   0u
#define KIND_HART   1u
#define KIND_SUB    2u
#define KIND_SCRUB  4u
#define KIND_CACHE  5u
#define ANY         0xFFFFFFFFu

/* Injection indices (Inj* of idscp_pkg). */
#define INJ_ITCM   0u
#define INJ_DTCM0  1u
#define INJ_DTCM1  2u
#define INJ_RF0    7u
#define INJ_VOTER  12u

/* Exit codes of the error tests. */
#define ERR_RC_REC      20  /* record missing or wrong */
#define ERR_RC_COUNT    21  /* counter wrong */
#define ERR_RC_DATA     22  /* data read back wrong */
#define ERR_RC_TRAP     23  /* trap missing, unexpected or wrong */
#define ERR_RC_INJ      24  /* injection register wrong */
#define ERR_RC_SUB      25  /* subordinate reply missing */
#define ERR_RC_IRQ      26  /* interrupt pending bit wrong */
#define ERR_RC_TIMEOUT  27  /* an awaited event never came */

#define EMU(off) (IDSCP_EMU_BASE + (off))

volatile uint32_t err_trap_count;
volatile uint32_t err_trap_cause;
volatile uint32_t err_trap_tval;

/* Trap recorder: keeps mcause and mtval, counts, and resumes after the faulting instruction
 * (its length read from memory). An interrupt (only the firmware-first one is ever enabled)
 * resumes at mepc after writing mtmrthr to 0, which drops the voter-threshold source. */
__asm__(
    "  .text\n"
    "  .align 6\n"
    "err_trap:\n"
    "  addi sp, sp, -8\n"
    "  sw   t0, 0(sp)\n"
    "  sw   t1, 4(sp)\n"
    "  csrr t0, mcause\n"
    "  la   t1, err_trap_cause\n"
    "  sw   t0, 0(t1)\n"
    "  csrr t0, mtval\n"
    "  la   t1, err_trap_tval\n"
    "  sw   t0, 0(t1)\n"
    "  la   t1, err_trap_count\n"
    "  lw   t0, 0(t1)\n"
    "  addi t0, t0, 1\n"
    "  sw   t0, 0(t1)\n"
    "  csrr t0, mcause\n"
    "  bgez t0, 2f\n"
    "  csrw 0x7c1, zero\n"
    "  j    3f\n"
    "2:\n"
    "  csrr t0, mepc\n"
    "  lhu  t1, 0(t0)\n"
    "  andi t1, t1, 3\n"
    "  xori t1, t1, 3\n"
    "  addi t0, t0, 2\n"
    "  bnez t1, 1f\n"
    "  addi t0, t0, 2\n"
    "1:\n"
    "  csrw mepc, t0\n"
    "3:\n"
    "  lw   t0, 0(sp)\n"
    "  lw   t1, 4(sp)\n"
    "  addi sp, sp, 8\n"
    "  mret\n");

static void err_trap_install(void) {
  extern char err_trap[];
  __asm__ volatile("csrw mtvec, %0" : : "r"(err_trap));
  err_trap_count = 0;
}

static uint32_t emu_rd(uint32_t off) { return top_rd32(EMU(off)); }
static void emu_wr(uint32_t off, uint32_t v) { top_wr32(EMU(off), v); }

static void err_fail(const char *what, uint32_t got, uint32_t exp) {
  con_puts(what);
  con_puts(" ");
  con_hex(got);
  con_puts(" expected ");
  con_hex(exp);
  con_putc('\n');
}

static uint32_t err_nbanks;

/* Frees every bank, clears the overflow flag, the interrupt causes and every counter. */
static void emu_reset_state(uint32_t nbanks) {
  err_nbanks = nbanks;
  for (uint32_t b = 0; b < nbanks; b++) emu_wr(IDSCP_EMU_REC_CLEAR_OFFSET(b), 1u);
  emu_wr(IDSCP_EMU_STATUS_OFFSET, IDSCP_EMU_STATUS_OVERFLOW_MASK);
  emu_wr(IDSCP_EMU_IRQ_STATUS_OFFSET, 0x1Fu);
  for (uint32_t g = 0; g < 8; g++) emu_wr(IDSCP_EMU_CORR_COUNT_OFFSET(g), 0u);
}

/* Arms injection register k: one bit, or two when b is not ANY. Reads it back, so that the
 * register write has completed before the caller's next access. */
static int emu_inject(uint32_t k, uint32_t a, uint32_t b) {
  uint32_t v = IDSCP_EMU_INJ_CTRL_ARM_MASK | (a << IDSCP_EMU_INJ_CTRL_BIT_A_SHIFT);
  if (b != ANY) v |= IDSCP_EMU_INJ_CTRL_DOUBLE_MASK | (b << IDSCP_EMU_INJ_CTRL_BIT_B_SHIFT);
  uint32_t r;
  emu_wr(IDSCP_EMU_INJ_CTRL_OFFSET(k), v);
  /* An owner that injects at once (the control core) may have cleared ARM already. */
  r = emu_rd(IDSCP_EMU_INJ_CTRL_OFFSET(k));
  if ((r & ~IDSCP_EMU_INJ_CTRL_ARM_MASK) != (v & ~IDSCP_EMU_INJ_CTRL_ARM_MASK)) {
    err_fail("INJ_CTRL read back", r, v);
    return ERR_RC_INJ;
  }
  return 0;
}

static int emu_inj_done(uint32_t k) {
  if ((emu_rd(IDSCP_EMU_INJ_CTRL_OFFSET(k)) & IDSCP_EMU_INJ_CTRL_ARM_MASK) != 0) {
    con_puts("injection ");
    con_hex(k);
    con_puts(" still armed\n");
    return ERR_RC_INJ;
  }
  return 0;
}

/* Number of valid records of source src (ANY: all). */
static uint32_t emu_count(uint32_t src) {
  uint32_t n = 0;
  for (uint32_t b = 0; b < err_nbanks; b++) {
    uint32_t s = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(b));
    if ((s & IDSCP_EMU_REC_SOURCE_VALID_MASK) == 0) continue;
    if (src == ANY || (s & IDSCP_EMU_REC_SOURCE_SRC_MASK) == src) n++;
  }
  return n;
}

/* Lowest bank holding a record of source src, or -1 after polls attempts. */
static int emu_find(uint32_t src, uint32_t polls) {
  for (uint32_t i = 0; i < polls; i++) {
    for (uint32_t b = 0; b < err_nbanks; b++) {
      uint32_t s = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(b));
      if ((s & IDSCP_EMU_REC_SOURCE_VALID_MASK) != 0 &&
          (s & IDSCP_EMU_REC_SOURCE_SRC_MASK) == src) {
        return (int)b;
      }
    }
  }
  return -1;
}

/* Lowest bank holding a record of source src from requester kind kind, or -1 after polls
 * attempts. */
static int emu_find_kind(uint32_t src, uint32_t kind, uint32_t polls) {
  for (uint32_t i = 0; i < polls; i++) {
    for (uint32_t b = 0; b < err_nbanks; b++) {
      uint32_t s = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(b));
      if ((s & IDSCP_EMU_REC_SOURCE_VALID_MASK) != 0 &&
          (s & IDSCP_EMU_REC_SOURCE_SRC_MASK) == src &&
          (emu_rd(IDSCP_EMU_REC_HART_OFFSET(b)) & IDSCP_EMU_REC_HART_KIND_MASK) == kind) {
        return (int)b;
      }
    }
  }
  return -1;
}

/* Checks the record of bank b; ANY skips a field. */
static int emu_check(int b, uint32_t src, uint32_t sev, uint32_t addr_hi, uint32_t addr,
                     uint32_t syn, uint32_t kind, uint32_t hart) {
  uint32_t s;
  uint32_t v;
  if (b < 0) {
    err_fail("record of source", 0xFFFFFFFFu, src);
    return ERR_RC_REC;
  }
  s = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(b));
  if ((s & IDSCP_EMU_REC_SOURCE_SRC_MASK) != src) {
    err_fail("REC_SOURCE.SRC", s, src);
    return ERR_RC_REC;
  }
  v = (s & IDSCP_EMU_REC_SOURCE_SEV_MASK) >> IDSCP_EMU_REC_SOURCE_SEV_SHIFT;
  if (v != sev) {
    err_fail("REC_SOURCE.SEV", v, sev);
    return ERR_RC_REC;
  }
  v = emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET(b));
  if (addr != ANY && v != addr) {
    err_fail("REC_ADDR_LO", v, addr);
    return ERR_RC_REC;
  }
  v = emu_rd(IDSCP_EMU_REC_ADDR_HI_OFFSET(b));
  if (addr_hi != ANY && v != addr_hi) {
    err_fail("REC_ADDR_HI", v, addr_hi);
    return ERR_RC_REC;
  }
  v = emu_rd(IDSCP_EMU_REC_SYNDROME_OFFSET(b));
  if (syn != ANY && v != syn) {
    err_fail("REC_SYNDROME", v, syn);
    return ERR_RC_REC;
  }
  v = emu_rd(IDSCP_EMU_REC_HART_OFFSET(b));
  if (kind != ANY && (v & IDSCP_EMU_REC_HART_KIND_MASK) != kind) {
    err_fail("REC_HART.KIND", v, kind);
    return ERR_RC_REC;
  }
  if (hart != ANY &&
      ((v & IDSCP_EMU_REC_HART_HART_MASK) >> IDSCP_EMU_REC_HART_HART_SHIFT) != hart) {
    err_fail("REC_HART.HART", v, hart);
    return ERR_RC_REC;
  }
  return 0;
}

static int emu_check_count(uint32_t group, uint32_t exp) {
  uint32_t v = emu_rd(IDSCP_EMU_CORR_COUNT_OFFSET(group));
  if (v != exp) {
    con_puts("group ");
    con_hex(group);
    err_fail(" CORR_COUNT", v, exp);
    return ERR_RC_COUNT;
  }
  return 0;
}

/* Checks that exactly n records of source src are held. */
static int emu_check_n(uint32_t src, uint32_t n) {
  uint32_t v = emu_count(src);
  if (v != n) {
    con_puts("source ");
    con_hex(src);
    err_fail(" records", v, n);
    return ERR_RC_REC;
  }
  return 0;
}

static void emu_clear(int b) {
  if (b >= 0) emu_wr(IDSCP_EMU_REC_CLEAR_OFFSET((uint32_t)b), 1u);
}

/* A word access that the compiler cannot merge, split or move. */
static inline uint32_t err_lw(uint32_t addr) {
  uint32_t v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  return v;
}

static inline void err_sw(uint32_t addr, uint32_t v) {
  __asm__ volatile("sw %0, 0(%1)" : : "r"(v), "r"(addr) : "memory");
}

/* Asks the testbench for one subordinate write and waits for its reply; returns the response
 * (0 OKAY, 2 SLVERR) or -1 when no reply came. */
static uint32_t err_sub_seq;

static int err_sub_write(uint32_t mbox, uint32_t addr, uint32_t data, uint32_t slverr_due) {
  uint32_t reply = mbox + ERR_REPLY_OFF;
  uint32_t want;
  err_sub_seq++;
  want = 0x5A000000u | (err_sub_seq << 8);
  top_wr32(ERR_SUB_ADDR, addr | (slverr_due ? 1u : 0u));
  top_wr32(ERR_SUB_DATA, data);
  for (uint32_t i = 0; i < 20000u; i++) {
    uint32_t v = top_rd32(reply);
    if ((v & 0xFFFFFF00u) == want) return (int)(v & 3u);
  }
  con_puts("no subordinate reply\n");
  return -1;
}

#endif
