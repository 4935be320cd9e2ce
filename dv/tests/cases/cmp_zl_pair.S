/* Compute hart: Zilsd register-pair loads and stores (LD, SD), written with .insn since the
 * toolchain predates the extension. Pairs written and read back in one access each, a
 * consumer of either register of a loaded pair right behind the LD, an SD whose rs2 + 1 comes
 * from the instruction right before it (forwarded) or from a load (held by the scoreboard),
 * SD of x0 (eight zero bytes), LD into x0 (no register written, x1 unchanged), misaligned LD
 * and SD (causes 4 and 6, mtval the address), an odd rd or rs2 (illegal instruction, mtval
 * the encoding), and an LD from an unmapped address (cause 5, neither register written).
 * Expected values follow from the Zilsd chapter of the unprivileged specification and the
 * compute pipeline page; compared with the reference model only. */
#include "idscp_test.h"
/* LD rd, off(rs1) and SD rs2, off(rs1): LOAD and STORE with funct3 = 3. */
#define LD(rd, off, rs1) .insn i 0x03, 3, rd, off(rs1)
#define SD(rs2, off, rs1) .insn s 0x23, 3, rs2, off(rs1)
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, zl_trap
  csrw  mtvec, t0
  li    s1, 0
  SCRATCH(s4)
  addi  s4, s4, 64            /* 8-byte aligned (the scratch area is 256-byte aligned) */
  TEST_NUM(1)
  li    a2, 0x01234567
  li    a3, 0x89abcdef
  SD(a2, 0, s4)
  LD(a4, 0, s4)
  CHECK(a4, 0x01234567)
  CHECK(a5, 0x89abcdef)
  lw    t0, 0(s4)
  CHECK(t0, 0x01234567)
  lw    t0, 4(s4)
  CHECK(t0, 0x89abcdef)
  TEST_NUM(2)
  /* Consumers of rd + 1 and rd right behind the LD. */
  li    t0, 0x00000011
  sw    t0, 8(s4)
  li    t0, 0x00000022
  sw    t0, 12(s4)
  LD(a0, 8, s4)
  add   a2, a1, a1
  add   a3, a0, a1
  CHECK(a2, 0x44)
  CHECK(a3, 0x33)
  LD(s2, 8, s4)
  sub   t0, s3, s2
  CHECK(t0, 0x11)
  TEST_NUM(3)
  /* rs2 + 1 of an SD from the instruction right before it, and from a load. */
  li    a6, 0x66
  li    a7, 0x70
  addi  a7, a7, 7
  SD(a6, 16, s4)
  lw    t0, 20(s4)
  CHECK(t0, 0x77)
  lw    a7, 0(s4)
  SD(a6, 24, s4)
  lw    t0, 28(s4)
  CHECK(t0, 0x01234567)
  lw    t0, 24(s4)
  CHECK(t0, 0x66)
  TEST_NUM(4)
  /* SD of x0 stores eight zero bytes; LD into x0 writes no register. */
  SD(zero, 0, s4)
  lw    t0, 0(s4)
  CHECK(t0, 0)
  lw    t0, 4(s4)
  CHECK(t0, 0)
  mv    t1, ra
  LD(zero, 8, s4)
  CHECK_REG(ra, t1)
  TEST_NUM(5)
  /* A pair loaded twice back to back: the younger load wins. */
  LD(a4, 8, s4)
  LD(a4, 16, s4)
  CHECK(a4, 0x66)
  CHECK(a5, 0x77)
  TEST_NUM(6)
  /* Misaligned LD and SD. */
  li    a4, 0x4444
  li    a5, 0x5555
  addi  t1, s4, 4
  la    s2, 1f
  LD(a4, 4, s4)
  j     test_fail
1:
  CHECK(a6, 4)
  CHECK_REG(a7, t1)
  CHECK(a4, 0x4444)
  CHECK(a5, 0x5555)
  la    s2, 2f
  SD(a2, 4, s4)
  j     test_fail
2:
  CHECK(a6, 6)
  CHECK_REG(a7, t1)
  lw    t0, 4(s4)
  CHECK(t0, 0)
  TEST_NUM(7)
  /* An odd rd or rs2 is reserved: illegal instruction. */
  la    s2, 3f
  .insn i 0x03, 3, a5, 0(s4)
  j     test_fail
3:
  CHECK(a6, 2)
  la    s2, 4f
  .insn s 0x23, 3, a3, 0(s4)
  j     test_fail
4:
  CHECK(a6, 2)
  CHECK(a5, 0x5555)
  TEST_NUM(8)
  /* An LD that faults writes neither register. */
  li    t1, 0x30000000
  la    s2, 5f
  LD(a4, 0, t1)
  j     test_fail
5:
  CHECK(a6, 5)
  CHECK_REG(a7, t1)
  CHECK(a4, 0x4444)
  CHECK(a5, 0x5555)
  CHECK(s1, 5)
  mv    ra, s0
  li    a0, 0
  ret

/* Trap handler: records mcause in a6 and mtval in a7, counts traps in s1 and resumes at the
 * recovery label in s2. */
  .align 6
zl_trap:
  csrr  a6, mcause
  csrr  a7, mtval
  addi  s1, s1, 1
  csrw  mepc, s2
  mret
