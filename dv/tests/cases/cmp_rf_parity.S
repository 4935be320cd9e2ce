/* Compute hart: workload for the register-file parity test. x10 is written once and then
 * read in a long loop. The testbench (+test=cmp_rf_parity) inverts the parity bit of hart 0's
 * x10 while the loop runs: hart 0 must stop before the instruction that read x10 commits and
 * raise an ErrSrcRegfile event, while the other harts finish and pass. Without injection
 * every hart passes. x10 and x14 are read by one instruction only (+test=cmp_rf_parity_both
 * inverts the parity of both: two events, x14 then x10). The branch right after the reader of
 * x10 is in EX while the marked instruction is in MEM (a hart running alone issues back to
 * back): it must neither redirect fetch nor train the predictor. */
#include "idscp_test.h"
#define LOOPS 3000
  .text
  .globl main
main:
  li    a0, 5
  li    a1, 0
  li    a2, LOOPS
  li    a3, 5
  li    a4, 0
1:
  addi  a2, a2, -1
  add   a1, a1, a3
  add   a3, a4, a0
  bnez  a2, 1b
  TEST_NUM(1)
  CHECK(a1, 5 * LOOPS)
  PASS
