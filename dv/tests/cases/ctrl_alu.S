/* Control core: register-register and register-immediate ALU instructions, LUI and AUIPC. */
#include "idscp_test.h"
  .text
  .globl main
main:
  TEST_NUM(1)
  li    a0, 0x12345678
  li    a1, 0x0f0f0f0f
  add   a2, a0, a1
  CHECK(a2, 0x21436587)
  TEST_NUM(2)
  sub   a2, a0, a1
  CHECK(a2, 0x03254769)
  TEST_NUM(3)
  and   a2, a0, a1
  CHECK(a2, 0x02040608)
  or    a2, a0, a1
  CHECK(a2, 0x1f3f5f7f)
  xor   a2, a0, a1
  CHECK(a2, 0x1d3b5977)
  TEST_NUM(4)
  li    a3, -5
  slt   a2, a3, a0
  CHECK(a2, 1)
  sltu  a2, a3, a0
  CHECK(a2, 0)
  slti  a2, a3, -4
  CHECK(a2, 1)
  sltiu a2, a3, -1
  CHECK(a2, 1)
  sltiu a2, zero, 1
  CHECK(a2, 1)
  TEST_NUM(5)
  addi  a2, a0, -0x800
  CHECK(a2, 0x12344e78)
  andi  a2, a0, 0x7ff
  CHECK(a2, 0x00000678)
  ori   a2, a0, -1
  CHECK(a2, 0xffffffff)
  xori  a2, a0, -1
  CHECK(a2, 0xedcba987)
  TEST_NUM(6)
  lui   a2, 0xfffff
  CHECK(a2, 0xfffff000)
1:
  auipc a2, 0
  la    a4, 1b
  CHECK_REG(a2, a4)
  TEST_NUM(7)
  add   zero, a0, a1
  CHECK(zero, 0)
  li    a5, 0x7fffffff
  addi  a5, a5, 1
  CHECK(a5, 0x80000000)
  PASS
