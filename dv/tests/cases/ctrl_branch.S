/* Control core: every conditional branch, taken and not taken, forward and backward, at the
 * signed/unsigned boundaries. s0 counts taken branches. */
#include "idscp_test.h"
#define TAKEN(insn, ra_, rb_) \
  insn ra_, rb_, 1f;          \
  j test_fail;                \
1:
#define NOT_TAKEN(insn, ra_, rb_) \
  insn ra_, rb_, test_fail
  .text
  .globl main
main:
  li    a0, -1
  li    a1, 1
  li    a2, 0x7fffffff
  li    a3, 0x80000000
  TEST_NUM(1)
  TAKEN(beq, a1, a1)
  NOT_TAKEN(beq, a0, a1)
  TAKEN(bne, a0, a1)
  NOT_TAKEN(bne, a2, a2)
  TEST_NUM(2)
  TAKEN(blt, a0, a1)
  NOT_TAKEN(blt, a1, a0)
  TAKEN(blt, a3, a2)
  NOT_TAKEN(blt, a1, a1)
  TEST_NUM(3)
  TAKEN(bge, a1, a0)
  TAKEN(bge, a1, a1)
  NOT_TAKEN(bge, a3, a2)
  TEST_NUM(4)
  TAKEN(bltu, a1, a0)
  NOT_TAKEN(bltu, a0, a1)
  TAKEN(bltu, a2, a3)
  TEST_NUM(5)
  TAKEN(bgeu, a0, a1)
  TAKEN(bgeu, a3, a3)
  NOT_TAKEN(bgeu, a2, a3)
  TEST_NUM(6)
  /* Backward branches: a loop of 10 iterations. */
  li    s0, 0
  li    a4, 10
2:
  addi  s0, s0, 1
  addi  a4, a4, -1
  bnez  a4, 2b
  CHECK(s0, 10)
  TEST_NUM(7)
  /* Alternating taken / not taken. */
  li    a4, 16
  li    s0, 0
3:
  andi  a5, a4, 1
  beqz  a5, 4f
  addi  s0, s0, 3
4:
  addi  a4, a4, -1
  bgtz  a4, 3b
  CHECK(s0, 24)
  PASS
