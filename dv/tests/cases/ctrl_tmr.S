/* Control core: workload for the triplication fault-injection test. A loop of ALU,
 * multiply, load and store work whose checksum is checked (expected value from a Python
 * replica of the loop), then a read of mtmrerr (0x7c0, the voter disagreement event count),
 * kept in s1 and stored to the scratch area. The testbench forces one copy of a triplicated
 * register while the loop runs and checks that every retirement still matches the model and
 * that mtmrerr counted each disagreement once. */
#include "idscp_test.h"
  .text
  .globl main
main:
  SCRATCH(s0)
  li    a0, 0
  li    a1, 1
  li    a2, 300
1:
  mul   a3, a1, a2
  add   a0, a0, a3
  andi  a4, a2, 0x3c
  add   t0, a4, s0
  sw    a0, 0(t0)
  xori  a4, a4, 0x20
  add   t0, a4, s0
  lw    a5, 0(t0)
  xor   a0, a0, a5
  add   a0, a0, a2
  addi  a1, a1, 2
  addi  a2, a2, -1
  bnez  a2, 1b
  TEST_NUM(1)
  CHECK(a0, 0x00c2cdc0)
  csrr  s1, 0x7c0
  sw    s1, 252(s0)
  PASS
