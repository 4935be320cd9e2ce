/* Compute hart: divisions killed by flushes. A division in the shadow of a taken branch, of
 * a jump and of a trapping instruction must not write its register; a division before a
 * mispredicted branch must; a division whose result register is overwritten by a younger
 * instruction must not win; back-to-back divisions with a data-dependent branch between them.
 * Run on all harts at once, the harts also contend for the shared divider. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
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
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
