/* Compute hart: mispredicts on every hart at once. Each hart runs a xorshift32 sequence from
 * its own seed and takes two branches on its bits per iteration, which no predictor can
 * learn, so every running hart mispredicts about once per iteration, interleaved with the
 * others. The sums are checked against the same sequence computed without branches. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  li    s2, 0x2545F491
  li    t0, 0x9E3779B9
  mul   t0, t0, tp
  xor   s2, s2, t0
  mv    s6, s2
  li    s3, 1000
  li    s4, 0
  li    s5, 0
1:
  slli  t0, s2, 13
  xor   s2, s2, t0
  srli  t0, s2, 17
  xor   s2, s2, t0
  slli  t0, s2, 5
  xor   s2, s2, t0
  andi  t1, s2, 1
  beqz  t1, 2f
  addi  s4, s4, 1
2:
  andi  t1, s2, 2
  bnez  t1, 3f
  addi  s5, s5, 3
3:
  addi  s3, s3, -1
  bnez  s3, 1b
  /* The same sums without branches. */
  mv    s2, s6
  li    s3, 1000
  li    s7, 0
  li    s8, 0
4:
  slli  t0, s2, 13
  xor   s2, s2, t0
  srli  t0, s2, 17
  xor   s2, s2, t0
  slli  t0, s2, 5
  xor   s2, s2, t0
  andi  t1, s2, 1
  add   s7, s7, t1
  srli  t1, s2, 1
  andi  t1, t1, 1
  xori  t1, t1, 1
  slli  t0, t1, 1
  add   t1, t1, t0
  add   s8, s8, t1
  addi  s3, s3, -1
  bnez  s3, 4b
  TEST_NUM(1)
  CHECK_REG(s4, s7)
  TEST_NUM(2)
  CHECK_REG(s5, s8)
  mv    ra, s0
  li    a0, 0
  ret
