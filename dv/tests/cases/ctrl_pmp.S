/* Control core: PMP. NA4, TOR and NAPOT entries with R, W and X permissions checked from
 * user mode; OFF; the priority of the lowest-numbered entry; user accesses that match no
 * entry; machine-mode accesses (unaffected unless locked); a locked entry applying to
 * machine mode and ignoring writes to its configuration and address. Access faults come
 * back through trap_skip.inc (cause in a3, tval in a4). */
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
#define OK_NOTRAP CHECK(a3, 0)
  .text
  .globl main
main:
  mv    s0, ra
  SCRATCH(a0)
  sw    s0, 252(a0)
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    a3, 0
  PMP_ALLOW_ALL
  SCRATCH(s0)
  /* Entry 0: NA4 over s0 + 0, read only. Entry 1: TOR [s0, s0 + 8), no permission (s0 + 0
   * is decided by entry 0). Entry 2: NAPOT over s0 + 16 .. s0 + 31, execute only. */
  srli  t0, s0, 2
  csrw  pmpaddr0, t0
  addi  t0, t0, 2
  csrw  pmpaddr1, t0
  addi  t0, s0, 16
  srli  t0, t0, 2
  ori   t0, t0, 1
  csrw  pmpaddr2, t0
  li    t0, 0x1f1c0811
  csrw  pmpcfg0, t0
  csrr  a1, pmpcfg0
  CHECK(a1, 0x1f1c0811)
  TEST_NUM(1)
  /* Machine mode: unlocked entries do not apply. */
  sw    s0, 0(s0)
  sw    s0, 4(s0)
  sw    s0, 16(s0)
  lw    a1, 4(s0)
  OK_NOTRAP
  CHECK_REG(a1, s0)
  TEST_NUM(2)
  U_ENTER(u1)
  lw    a1, 0(s0)
  OK_NOTRAP
  CHECK_REG(a1, s0)
  lh    a1, 2(s0)
  OK_NOTRAP
  sw    a1, 0(s0)
  FAULTS(7, s0)
  addi  a2, s0, 1
  sb    a1, 1(s0)
  FAULTS(7, a2)
  addi  a2, s0, 4
  lw    a1, 4(s0)
  FAULTS(5, a2)
  sh    a1, 6(s0)
  addi  a2, s0, 6
  FAULTS(7, a2)
  addi  a2, s0, 20
  lw    a1, 20(s0)
  FAULTS(5, a2)
  lw    a1, 32(s0)
  OK_NOTRAP
  sw    a1, 36(s0)
  OK_NOTRAP
  ecall
  CHECK(a3, 8)
  li    a3, 0
  TEST_NUM(3)
  /* Entry 2 off: s0 + 20 falls through to entry 3. */
  li    t0, 0x00ff0000
  csrc  pmpcfg0, t0
  U_ENTER(u2)
  lw    a1, 20(s0)
  OK_NOTRAP
  ecall
  li    a3, 0
  TEST_NUM(4)
  /* Entry 3 covers only the ITCM region (NAPOT 0 .. 1 MB): a user access to the DTCM
   * matches no entry and fails; a machine access succeeds. */
  li    t0, 0x1ffff
  csrw  pmpaddr3, t0
  addi  a2, s0, 32
  lw    a1, 0(a2)
  OK_NOTRAP
  U_ENTER(u3)
  lw    a1, 0(a2)
  FAULTS(5, a2)
  sw    a1, 0(a2)
  FAULTS(7, a2)
  ecall
  li    a3, 0
  TEST_NUM(5)
  /* User fetch from a region without X faults (entry 2 re-enabled without X, over code). */
  li    t0, -1
  csrw  pmpaddr3, t0
  la    t0, ufetch
  srli  t0, t0, 2
  csrw  pmpaddr2, t0
  li    t0, 0x00ff0000
  csrc  pmpcfg0, t0
  li    t0, 0x00130000
  csrs  pmpcfg0, t0
  U_ENTER(u4)
  la    a2, ufetch
  jalr  ra, 0(a2)
  FAULTS(1, a2)
  ecall
  li    a3, 0
  li    t0, 0x00ff0000
  csrc  pmpcfg0, t0
  TEST_NUM(6)
  /* Lock entry 1 as NA4 over s0 + 8, read only: machine-mode stores fault, its
   * configuration and address ignore writes. */
  addi  t0, s0, 8
  srli  t0, t0, 2
  csrw  pmpaddr1, t0
  li    t0, 0x0000ff00
  csrc  pmpcfg0, t0
  li    t0, 0x00009100
  csrs  pmpcfg0, t0
  addi  a2, s0, 8
  lw    a1, 8(s0)
  OK_NOTRAP
  sw    a1, 8(s0)
  FAULTS(7, a2)
  li    t0, 0x00000f00
  csrs  pmpcfg0, t0
  csrr  a1, pmpcfg0
  srli  a1, a1, 8
  andi  a1, a1, 0xff
  CHECK(a1, 0x91)
  csrr  a4, pmpaddr1
  csrw  pmpaddr1, zero
  csrr  a1, pmpaddr1
  CHECK_REG(a1, a4)
  lw    a1, 12(s0)
  OK_NOTRAP
  sw    a1, 12(s0)
  OK_NOTRAP
  TEST_NUM(7)
  SCRATCH(a0)
  lw    ra, 252(a0)
  li    a0, 0
  ret
  .align 2
ufetch:
  nop
  ret
#include "trap_skip.inc"
