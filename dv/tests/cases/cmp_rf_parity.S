/* Compute hart: workload for the register-file parity test. x10 is written once and then
 * read in a long loop. The testbench (+test=cmp_rf_parity) inverts the parity bit of hart 0's
 * x10 while the loop runs: hart 0 must stop before the instruction that read x10 commits and
 * raise an ErrSrcRegfile event, while the other harts finish and pass. Without injection
 * every hart passes. */
#include "idscp_test.h"
#define LOOPS 3000
  .text
  .globl main
main:
  li    a0, 5
  li    a1, 0
  li    a2, LOOPS
1:
  add   a1, a1, a0
  addi  a2, a2, -1
  bnez  a2, 1b
  TEST_NUM(1)
  CHECK(a1, 5 * LOOPS)
  PASS
