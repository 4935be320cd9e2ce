/* Compute hart: workload of the register-file scrubber test (+test=cmp_rf_scrub). s8, s9 and
 * t6 (x24, x25, x31) are written and never read, so an upset of them is found only by the
 * background scrubber (the compute pipeline specification, "Register-file scrubber"):
 * - a0 = 5 marks the start of the first loop, in which the testbench upsets hart 0's s8 (a data
 *   bit) and then s9 (the second copy of its valid bit);
 * - s8 is written again between the two loops (the write that ends its upset); the testbench
 *   upsets it once more in the second loop;
 * - a0 = 7 marks a sled of 64 NOPs (no register write), after which the hart's next register
 *   write is t6 = 0x70F: the testbench arms hart 1's register-file injection on a0 = 7.
 * Every constant fits one ADDI, so each of those registers is written by one instruction that
 * reads no register. The loops read only a1, a2 and a3; every hart passes with or without the
 * upsets, and the scrubber's events must not stop it. */
#include "idscp_test.h"
#define LOOPS 400
  .text
  .globl main
main:
  li    s8, 0x234
  li    s9, 0x567
  li    a1, 0
  li    a3, 3
  li    a2, LOOPS
  li    a0, 5
1:
  addi  a2, a2, -1
  add   a1, a1, a3
  bnez  a2, 1b
  li    s8, 0x321
  li    a2, LOOPS
2:
  addi  a2, a2, -1
  add   a1, a1, a3
  bnez  a2, 2b
  li    a0, 7
  .option push
  .option norvc
  .rept 64
  nop
  .endr
  .option pop
  li    t6, 0x70f
  li    a2, LOOPS
3:
  addi  a2, a2, -1
  add   a1, a1, a3
  bnez  a2, 3b
  TEST_NUM(1)
  CHECK(a1, 3 * 3 * LOOPS)
  PASS
