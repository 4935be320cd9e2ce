/* Compute hart: back-to-back dependent instructions through every forwarding source: ALU to
 * ALU chains, load to use, multiply to use, divide to use, CSR read to use, JAL/JALR link to
 * use, compressed and 32-bit mixed, store after dependent load, and a value written twice in
 * a row (the younger write must win), and branches whose rs2 is a late result right behind its
 * producer. */
#include "idscp_test.h"
#include "cmp_late_rs2.inc"
  .text
  .globl main
main:
  SCRATCH(s0)
  TEST_NUM(1)
  li    a0, 1
  add   a1, a0, a0
  add   a2, a1, a0
  add   a3, a2, a1
  add   a4, a3, a2
  add   a5, a4, a3
  add   a6, a5, a4
  add   a7, a6, a5
  CHECK(a7, 34)
  TEST_NUM(2)
  sw    a7, 0(s0)
  lw    t0, 0(s0)
  addi  t1, t0, 1
  sw    t1, 4(s0)
  lw    t3, 4(s0)
  lw    t4, 4(s0)
  add   t5, t3, t4
  CHECK(t5, 70)
  TEST_NUM(3)
  li    a0, 7
  mul   a1, a0, a0
  mul   a2, a1, a0
  addi  a3, a2, 1
  CHECK(a3, 344)
  mulh  a4, a3, a3
  add   a4, a4, a3
  CHECK(a4, 344)
  TEST_NUM(4)
  li    a0, 1000
  li    a1, 7
  div   a2, a0, a1
  addi  a3, a2, 0
  rem   a4, a0, a1
  add   a5, a4, a3
  CHECK(a5, 148)
  divu  a2, a2, a1
  divu  a2, a2, a1
  CHECK(a2, 2)
  TEST_NUM(5)
  csrwi mscratch, 9
  csrr  a0, mscratch
  addi  a1, a0, 1
  CHECK(a1, 10)
  csrrw a2, mscratch, a1
  csrr  a3, mscratch
  add   a4, a2, a3
  CHECK(a4, 19)
  TEST_NUM(6)
  jal   a0, 1f
1:
  sub   a1, a0, zero
  la    a2, 1b
  CHECK_REG(a1, a2)
  TEST_NUM(7)
  .option push
  .option rvc
  c.li  a0, 3
  c.addi a0, 4
  addi  a0, a0, 5
  c.slli a0, 2
  c.mv  a1, a0
  c.add a1, a0
  .option pop
  CHECK(a1, 96)
  TEST_NUM(8)
  li    a0, 1
  li    a0, 2
  addi  a1, a0, 0
  CHECK(a1, 2)
  lw    a0, 0(s0)
  li    a0, 5
  addi  a1, a0, 0
  CHECK(a1, 5)
  TEST_NUM(9)
  /* Store data forwarded from the instruction just before. */
  li    a0, 0x55
  addi  a0, a0, 1
  sb    a0, 8(s0)
  addi  a0, a0, 1
  sh    a0, 10(s0)
  lw    a1, 8(s0)
  li    t2, 0x00570056
  and   a1, a1, t2
  CHECK(a1, 0x00570056)
  LATE_RS2_BRANCHES
  PASS
