/* Compute hart: FENCE.I over code modified during the run. Each hart owns a two-instruction
 * slot in the memory window (addi a0, a0, imm; ret), calls it once as loaded (imm 0), so
 * that the slot has been fetched and its return predicted, then rewrites the immediate to
 * i = 1 .. 20, each time followed by FENCE.I and a call of the slot. A fetch of stale code
 * after the FENCE.I gives a wrong sum (210 expected). A second pass rewrites the slot's
 * first instruction into a branch-free subtract, so the instruction itself changes too. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    s1, fencei_code
  slli  t0, tp, 4
  add   s1, s1, t0
  li    a0, 0
  fence.i
  jalr  ra, 0(s1)
  TEST_NUM(1)
  CHECK(a0, 0)
  li    s2, 1
  li    s3, 21
  li    s4, 0x00050513      /* addi a0, a0, 0 */
1:
  slli  t0, s2, 20
  or    t0, t0, s4
  sw    t0, 0(s1)
  fence.i
  jalr  ra, 0(s1)
  addi  s2, s2, 1
  bne   s2, s3, 1b
  TEST_NUM(2)
  CHECK(a0, 210)
  /* sub a0, a0, a1 with a1 = i: 210 - (1 + .. + 20) = 0. */
  li    t0, 0x40b50533      /* sub a0, a0, a1 */
  sw    t0, 0(s1)
  fence.i
  li    s2, 1
2:
  mv    a1, s2
  jalr  ra, 0(s1)
  addi  s2, s2, 1
  bne   s2, s3, 2b
  TEST_NUM(3)
  CHECK(a0, 0)
  mv    ra, s0
  li    a0, 0
  ret

  .data
  .align 4
fencei_code:
  .rept 4
  .word 0x00050513          /* addi a0, a0, 0 */
  .word 0x00008067          /* ret */
  .word 0
  .word 0
  .endr
