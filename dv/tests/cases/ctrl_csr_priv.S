/* Control core: the read-zero CSRs, mconfigptr, mcounteren, mstatus.TW and mstatus.MPRV.
 *
 * 1. pmpcfg1-3, pmpaddr4-15, mhpmevent3-31, mhpmcounter3-31(h), mcounteren and mstatush read
 *    0 after CSRRW/S/C and immediate writes of all ones; pmpcfg0 and pmpaddr0 keep their
 *    values.
 * 2. mconfigptr reads 0; a write (CSRRW, CSRRS with rs1 != x0, CSRRSI with uimm != 0) is an
 *    illegal instruction that leaves rd unchanged.
 * 3. mcounteren is 0: cycle, time, instret and cycleh are illegal in user mode (and in
 *    machine mode: the core has no user-level counters).
 * 4. mstatus.TW reads back; a user-mode WFI is illegal with TW = 1 and waits for an
 *    interrupt with TW = 0 (the testbench raises the timer line after a delay; the reference
 *    model alone retires the WFI at once); a machine-mode WFI with TW = 1 waits.
 * 5. mstatus.MPRV: with MPP = U, machine-mode loads and stores obey PMP entries that apply
 *    to user mode only, fetch does not; traps and MRET to machine mode keep MPRV; with
 *    MPP = M machine-mode accesses are unrestricted; MRET to user mode clears MPRV.
 * Traps come back through trap_skip.inc (cause in a3, tval in a4, mepc in a5).
 *
 * ctrl_csr_priv_qemu.S builds this program with CSR_PRIV_QEMU defined: without the parts in
 * which QEMU differs from the control core's specification (the writes of 1, machine-mode
 * counter reads, the WFIs of 4 that wait), so that the rest can be compared with QEMU. */
#define HAVE_IRQ_CLEAR
#include "idscp_test.h"
#define U_ENTER(label)   \
  la t0, label;          \
  csrw mepc, t0;         \
  li t0, 0x1800;         \
  csrc mstatus, t0;      \
  mret;                  \
label:
#define FAULTS(cause, addr) \
  CHECK(a3, cause);         \
  CHECK_REG(a4, addr);      \
  li a3, 0
#define ILLEGAL(insn) \
  CHECK(a3, 2);       \
  CHECK(a4, insn);    \
  li a3, 0
#define OK_NOTRAP CHECK(a3, 0)
#define MSTATUS_MPRV 0x20000
#define MSTATUS_TW   0x200000
/* A write of all ones (t0) to CSR n and a read; both values are ORed into a2, which must
 * stay 0. */
#define ZERO_CSR(n)      \
  csrrw a1, n, t0;       \
  or    a2, a2, a1;      \
  csrr  a1, n;           \
  or    a2, a2, a1
/* Every form of write to CSR n, each followed by a read that must give 0 (t0 = all ones). */
#define ZERO_CSR_ALL(n)  \
  csrw  n, t0;           \
  csrr  a1, n;           \
  bnez  a1, test_fail;   \
  csrrs a1, n, t0;       \
  bnez  a1, test_fail;   \
  csrrc a1, n, t0;       \
  bnez  a1, test_fail;   \
  csrrwi a1, n, 31;      \
  bnez  a1, test_fail;   \
  csrrsi a1, n, 31;      \
  bnez  a1, test_fail;   \
  csrr  a1, n;           \
  bnez  a1, test_fail
/* ZERO_CSR over count CSRs from first, ZERO_CSR_ALL on the first and the last. */
#define ZERO_RANGE(first, count)  \
  li    a2, 0;                    \
  ZERO_CSR_ALL(first);            \
  ZERO_CSR_ALL(first + count - 1); \
  .set csr_n, first + 1;          \
  .rept count - 2;                \
  ZERO_CSR(csr_n);                \
  .set csr_n, csr_n + 1;          \
  .endr;                          \
  bnez  a2, test_fail
  .text
  .globl main
main:
  SCRATCH(a0)
  sw    ra, 252(a0)
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    a3, 0
  PMP_ALLOW_ALL
  li    t0, 0x1234
  csrw  pmpaddr0, t0

#ifndef CSR_PRIV_QEMU
  TEST_NUM(1)
  li    t0, -1
  ZERO_RANGE(0x3a1, 3)     /* pmpcfg1-3 */
  ZERO_RANGE(0x3b4, 12)    /* pmpaddr4-15 */
  TEST_NUM(2)
  li    t0, -1
  ZERO_RANGE(0x323, 29)    /* mhpmevent3-31 */
  TEST_NUM(3)
  li    t0, -1
  ZERO_RANGE(0xb03, 29)    /* mhpmcounter3-31 */
  TEST_NUM(4)
  li    t0, -1
  ZERO_RANGE(0xb83, 29)    /* mhpmcounter3h-31h */
  TEST_NUM(5)
  li    t0, -1
  ZERO_CSR_ALL(mcounteren)
  ZERO_CSR_ALL(mstatush)
  TEST_NUM(6)
  csrr  a1, pmpcfg0
  CHECK(a1, 0x1f000000)
  csrr  a1, pmpaddr0
  CHECK(a1, 0x1234)
  csrr  a1, pmpaddr3
  CHECK(a1, 0xffffffff)
  OK_NOTRAP
  CHECK(s1, 0)

#endif
  TEST_NUM(7)
  /* mconfigptr: reads 0, writes are illegal and leave rd unchanged. */
  li    a1, 0x55
  csrr  a1, mconfigptr
  CHECK(a1, 0)
  csrrs a1, mconfigptr, zero
  CHECK(a1, 0)
  csrrsi a1, mconfigptr, 0
  CHECK(a1, 0)
  OK_NOTRAP
  li    t0, -1
  li    a1, 0x55
  csrw  mconfigptr, t0     /* csrrw x0, 0xf15, t0 */
  ILLEGAL(0xf1529073)
  csrrs a1, mconfigptr, t0 /* csrrs a1, 0xf15, t0 */
  ILLEGAL(0xf152a5f3)
  CHECK(a1, 0x55)
  csrrsi a1, mconfigptr, 1 /* csrrsi a1, 0xf15, 1 */
  ILLEGAL(0xf150e5f3)
  CHECK(a1, 0x55)
  csrrc a1, mconfigptr, t0 /* csrrc a1, 0xf15, t0 */
  ILLEGAL(0xf152b5f3)
  CHECK(a1, 0x55)
  CHECK(s1, 4)

  TEST_NUM(8)
  /* No counter is visible to user mode (mcounteren = 0). */
  csrr  a1, mcounteren
  CHECK(a1, 0)
  li    a1, 0x66
  /* (The checks in user mode are branches only; a failure there still ends the test.) */
  U_ENTER(u_cnt)
  rdcycle a1
  ILLEGAL(0xc00025f3)
  rdtime a1
  ILLEGAL(0xc01025f3)
  rdinstret a1
  ILLEGAL(0xc02025f3)
  rdcycleh a1
  ILLEGAL(0xc80025f3)
  ecall
  CHECK(a3, 8)
  CHECK(a1, 0x66)
  li    a3, 0
#ifndef CSR_PRIV_QEMU
  /* Machine mode has no user-level counters either. */
  rdcycle a1
  ILLEGAL(0xc00025f3)
  rdinstret a1
  ILLEGAL(0xc02025f3)
  CHECK(a1, 0x66)
  CHECK(s1, 11)
#endif

  TEST_NUM(9)
  /* mstatus.TW reads back; user-mode WFI with TW = 1 is illegal. */
  li    t0, MSTATUS_TW
  csrs  mstatus, t0
  csrr  a1, mstatus
  and   a1, a1, t0
  CHECK(a1, MSTATUS_TW)
  U_ENTER(u_tw1)
  wfi
  ILLEGAL(0x10500073)
  ecall
  CHECK(a3, 8)
  li    a3, 0
  csrr  a1, mstatus
  li    t0, MSTATUS_TW
  and   a1, a1, t0
  CHECK(a1, MSTATUS_TW)

#ifndef CSR_PRIV_QEMU
  TEST_NUM(10)
  /* Machine-mode WFI with TW = 1 is legal: it waits for the external line (MIE = 0, so no
   * trap follows). */
  li    s0, IDSCP_TB_IRQ
  csrci mstatus, 8
  li    t0, 0x800
  csrw  mie, t0
  li    t0, (20 << 8) | IDSCP_TB_IRQ_MEIP
  sw    t0, 0(s0)
  wfi
  jal   irq_clear
  csrw  mie, zero
  OK_NOTRAP
  CHECK(s1, 13)

  TEST_NUM(11)
  /* TW = 0: a user-mode WFI waits for the timer line, then the interrupt is taken at the
   * next instruction (a3 = its cause; the model alone has no interrupt and leaves a3 = 0). */
  li    t0, MSTATUS_TW
  csrc  mstatus, t0
  csrr  a1, mstatus
  and   a1, a1, t0
  CHECK(a1, 0)
  li    t0, 0x80
  csrw  mie, t0
  U_ENTER(u_tw0)
  li    t0, (60 << 8) | IDSCP_TB_IRQ_MTIP
  sw    t0, 0(s0)
  wfi
  mv    a2, a3
  ecall
  CHECK(a3, 8)
  li    a3, 0
  csrw  mie, zero
  beqz  a2, 1f
  CHECK(a2, 0x80000007)
1:

#endif
  TEST_NUM(12)
  /* MPRV. Entry 0: NA4 over a0 + 0, R. Entry 1: NA4 over a0 + 4, no permission. Entry 2:
   * NA4 over mprv_fn, R only (no X). Entry 3: RWX everywhere else. None is locked. */
  SCRATCH(a0)
  li    a1, 0x5a5a1234
  sw    a1, 0(a0)
  sw    a1, 4(a0)
  srli  t0, a0, 2
  csrw  pmpaddr0, t0
  addi  t0, t0, 1
  csrw  pmpaddr1, t0
  la    t0, mprv_fn
  srli  t0, t0, 2
  csrw  pmpaddr2, t0
  li    t0, 0x1f111011
  csrw  pmpcfg0, t0
  /* MPRV = 0: machine mode is not restricted. */
  lw    a2, 4(a0)
  sw    a2, 0(a0)
  sw    a2, 4(a0)
  OK_NOTRAP
  TEST_NUM(13)
  /* MPRV = 1, MPP = U: loads and stores are checked as user mode. */
  li    t0, 0x1800
  csrc  mstatus, t0
  li    t0, MSTATUS_MPRV
  csrs  mstatus, t0
  csrr  a1, mstatus
  li    t0, MSTATUS_MPRV | 0x1800
  and   a1, a1, t0
  CHECK(a1, MSTATUS_MPRV)
  lw    a2, 0(a0)
  OK_NOTRAP
  CHECK(a2, 0x5a5a1234)
  lbu   a2, 3(a0)
  OK_NOTRAP
  CHECK(a2, 0x5a)
  sw    a2, 0(a0)
  FAULTS(7, a0)
  /* The trap and the MRET back to machine mode kept MPRV; MRET set MPP to U. */
  csrr  a1, mstatus
  li    t0, MSTATUS_MPRV | 0x1800
  and   a1, a1, t0
  CHECK(a1, MSTATUS_MPRV)
  addi  a1, a0, 1
  sb    a2, 1(a0)
  FAULTS(7, a1)
  addi  a1, a0, 4
  lw    a2, 4(a0)
  FAULTS(5, a1)
  addi  a1, a0, 6
  sh    a2, 6(a0)
  FAULTS(7, a1)
  lw    a2, 8(a0)
  sw    a2, 8(a0)
  OK_NOTRAP
  /* Fetch uses the current privilege: mprv_fn (no X for user mode) runs. */
  jal   ra, mprv_fn
  OK_NOTRAP
  CHECK(a2, 7)
  TEST_NUM(14)
  /* MPRV = 1, MPP = M: machine-mode accesses are unrestricted. */
  li    t0, 0x1800
  csrs  mstatus, t0
  lw    a2, 4(a0)
  li    a1, 0x0bad0bad
  sw    a1, 0(a0)
  sw    a2, 4(a0)
  OK_NOTRAP
  lw    a2, 0(a0)
  CHECK_REG(a2, a1)
  /* MRET to machine mode keeps MPRV. */
  la    t0, 2f
  csrw  mepc, t0
  mret
2:
  csrr  a1, mstatus
  li    t0, MSTATUS_MPRV | 0x1800
  and   a1, a1, t0
  CHECK(a1, MSTATUS_MPRV)
  TEST_NUM(15)
  /* MRET to user mode clears MPRV. */
  U_ENTER(u_mprv)
  lw    a2, 0(a0)
  OK_NOTRAP
  sw    a2, 0(a0)
  FAULTS(7, a0)
  ecall
  CHECK(a3, 8)
  li    a3, 0
  csrr  a1, mstatus
  li    t0, MSTATUS_MPRV
  and   a1, a1, t0
  CHECK(a1, 0)
  sw    a2, 0(a0)
  lw    a2, 4(a0)
  OK_NOTRAP

  TEST_NUM(16)
  csrw  mstatus, zero
  PMP_ALLOW_ALL
  SCRATCH(a0)
  lw    ra, 252(a0)
  li    a0, 0
  ret

  .align 2
mprv_fn:
  li    a2, 7        /* c.li and c.jr: both in the 4-byte grain of entry 2 */
  ret
  .align 2

/* Drops every line and waits for the register write to complete (keeps t1). */
irq_clear:
  li    s0, IDSCP_TB_IRQ
  sw    zero, 0(s0)
  lw    t0, 0(s0)
  ret
#include "trap_skip.inc"
