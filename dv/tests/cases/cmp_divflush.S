/* Compute hart: divisions killed by flushes. A division in the shadow of a taken branch, of
 * a jump and of a trapping instruction must not write its register; a division before a
 * mispredicted branch must; a division whose result register is overwritten by a younger
 * instruction must not win; back-to-back divisions with a data-dependent branch between them.
 * Run on all harts at once, the harts also contend for the shared divider. A division started
 * in EX and killed by the ECALL before it (a hart running alone) while its divisor is changed
 * by the trap handler: the division executed again must give the new quotient, and so must
 * the next one (a divider that kept the killed division would deliver its result). Tests 13
 * and 14 repeat that with a handler of two instructions whose code is already in the cache,
 * so that on a hart alone the division is issued again within the divider's latency: a
 * divider that ignored the kill would still be busy with the killed division and deliver its
 * quotient (333) to the new one (142); they run first, before any other division is killed.
 * Branches whose rs2 is a late result (load, multiply, CSR read) right behind its producer. */
#include "idscp_test.h"
#include "cmp_late_rs2.inc"
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  /* 13, 14 (first, so that no killed division comes before them): the fast handler resumes
   * at s7 (it stays in machine mode, so jr replaces mret). */
  TEST_NUM(13)
  la    t0, div_trap_fast
  csrw  mtvec, t0
  la    s7, 12f
  ecall
12:
  li    a0, 1000
  li    s8, 2
  la    s7, 14f
13:
  li    a1, 3
  .align 3
  ecall
14:
  div   a5, a0, a1
  CHECK(a5, 142)
  TEST_NUM(14)
  addi  s8, s8, -1
  bnez  s8, 13b
  la    t0, trap_skip
  csrw  mtvec, t0
  li    a0, 1000
  li    a1, 3
  TEST_NUM(1)
  li    a2, 77
  beq   a0, a0, 1f
  div   a2, a0, a1
  div   a2, a2, a1
1:
  CHECK(a2, 77)
  TEST_NUM(2)
  li    a3, 55
  j     2f
  divu  a3, a0, a1
2:
  CHECK(a3, 55)
  TEST_NUM(3)
  div   a4, a0, a1
  bne   a4, a0, 3f
  j     test_fail
3:
  CHECK(a4, 333)
  TEST_NUM(4)
  li    a5, 11
  ecall
  div   a5, a0, a1
  CHECK(a3, 11)
  TEST_NUM(5)
  li    a5, 11
  .word 0xffffffff
  div   a5, a0, a1
  CHECK(a5, 333)
  TEST_NUM(6)
  div   a2, a0, a1
  li    a2, 9
  CHECK(a2, 9)
  rem   a2, a0, a1
  addi  a2, a2, 0
  CHECK(a2, 1)
  TEST_NUM(7)
  li    a6, 0
  li    a7, 40
4:
  divu  t3, a7, a1
  andi  t4, a7, 1
  beqz  t4, 5f
  remu  t5, a7, a1
  add   a6, a6, t5
5:
  add   a6, a6, t3
  addi  a7, a7, -1
  bnez  a7, 4b
  CHECK(a6, 279)
  TEST_NUM(8)
  CHECK(s1, 2)
  TEST_NUM(9)
  la    t0, div_trap
  csrw  mtvec, t0
  li    a0, 1000
  li    a1, 3
  ecall
  div   a5, a0, a1
  CHECK(a5, 142)
  TEST_NUM(10)
  divu  a6, a0, a1
  CHECK(a6, 142)
  TEST_NUM(11)
  li    a1, 9
  ecall
  rem   a5, a0, a1
  rem   a6, a0, a1
  CHECK(a5, 6)
  TEST_NUM(12)
  CHECK(a6, 6)
  /* The branch checks take s0 for their scratch area: keep ra in s1 (the trap count has been
   * checked). */
  mv    s1, s0
  LATE_RS2_BRANCHES
  mv    ra, s1
  li    a0, 0
  ret

/* ECALL handler of tests 9 to 11: resume after the ECALL with a new divisor. */
  .align 2
div_trap:
  csrr  t0, mepc
  addi  t0, t0, 4
  csrw  mepc, t0
  li    a1, 7
  mret

/* ECALL handler of tests 13 and 14: a new divisor, back to s7. */
  .align 3
div_trap_fast:
  li    a1, 7
  jr    s7
#include "trap_skip.inc"
