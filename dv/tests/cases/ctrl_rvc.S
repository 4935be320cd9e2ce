/* Control core: every RV32C instruction (integer), with its expanded result checked. */
#include "idscp_test.h"
  .text
  .globl main
  .option push
  .option rvc
main:
  mv    s1, sp
  SCRATCH(sp)
  addi  sp, sp, 128
  TEST_NUM(1)
  c.addi4spn s0, sp, 16
  addi  a0, sp, 16
  CHECK_REG(s0, a0)
  c.li  a0, -3
  CHECK(a0, -3)
  c.li  a1, 31
  c.addi a1, -1
  CHECK(a1, 30)
  c.lui a2, 0xfffff
  CHECK(a2, 0xfffff000)
  c.lui a2, 1
  CHECK(a2, 0x1000)
  TEST_NUM(2)
  mv    a3, sp
  c.addi16sp sp, -64
  addi  a4, a3, -64
  CHECK_REG(sp, a4)
  c.addi16sp sp, 64
  CHECK_REG(sp, a3)
  TEST_NUM(3)
  li    s0, 0x80000010
  c.srli s0, 4
  CHECK(s0, 0x08000001)
  li    s0, 0x80000010
  c.srai s0, 4
  CHECK(s0, 0xf8000001)
  c.andi s0, 0x11
  CHECK(s0, 0x00000001)
  c.slli s0, 31
  CHECK(s0, 0x80000000)
  TEST_NUM(4)
  li    a0, 0x0ff0
  li    a1, 0x00ff
  mv    a2, a0
  c.sub a2, a1
  CHECK(a2, 0x0ef1)
  mv    a2, a0
  c.xor a2, a1
  CHECK(a2, 0x0f0f)
  mv    a2, a0
  c.or  a2, a1
  CHECK(a2, 0x0fff)
  mv    a2, a0
  c.and a2, a1
  CHECK(a2, 0x00f0)
  c.mv  a3, a0
  CHECK(a3, 0x0ff0)
  c.add a3, a1
  CHECK(a3, 0x10ef)
  TEST_NUM(5)
  c.swsp a3, 8(sp)
  c.lwsp a4, 8(sp)
  CHECK(a4, 0x10ef)
  addi  s0, sp, 32
  c.sw  a0, 4(s0)
  c.lw  a5, 4(s0)
  CHECK(a5, 0x0ff0)
  lw    a5, 36(sp)
  CHECK(a5, 0x0ff0)
  TEST_NUM(6)
  li    s0, 0
  c.beqz s0, 1f
  j     test_fail
1:
  c.bnez s0, test_fail
  li    s0, 5
2:
  c.addi s0, -1
  c.bnez s0, 2b
  c.beqz s0, 3f
  j     test_fail
3:
  c.nop
  TEST_NUM(7)
  mv    sp, s1
  .option pop
  PASS
