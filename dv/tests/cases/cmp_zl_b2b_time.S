/* Compute hart alone: memory operations issue back to back. 32 independent stores and then
 * 32 independent loads in straight-line code, timed with mcycle on a second pass (the first
 * fills the instruction cache): each block of 32 must take under 48 cycles, where issuing one
 * memory operation every other cycle would take 64. Run on a hart alone with no port stalls,
 * cache misses or replays (the tests.list line). */
#include "idscp_test.h"
  .text
  .globl main
main:
  SCRATCH(s4)
  li    s5, 2                 /* passes */
  li    a0, 0x01010101
1:
  csrr  s6, mcycle
  .rept 32
  sw    a0, 0(s4)
  .endr
  csrr  s7, mcycle
  .rept 32
  lw    a1, 4(s4)
  .endr
  csrr  s8, mcycle
  addi  s5, s5, -1
  bnez  s5, 1b
  TEST_NUM(1)
  sub   t0, s7, s6
  li    t1, 48
  bgeu  t0, t1, test_fail
  TEST_NUM(2)
  sub   t0, s8, s7
  bgeu  t0, t1, test_fail
  li    a0, 0
  ret
