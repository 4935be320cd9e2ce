/* Control core: shifts by register and by immediate, amounts 0, 1, 31 and amounts above 31
 * (only bits 4:0 count). */
#include "idscp_test.h"
  .text
  .globl main
main:
  li    a0, 0x80000001
  TEST_NUM(1)
  slli  a1, a0, 0
  CHECK(a1, 0x80000001)
  slli  a1, a0, 1
  CHECK(a1, 0x00000002)
  slli  a1, a0, 31
  CHECK(a1, 0x80000000)
  TEST_NUM(2)
  srli  a1, a0, 1
  CHECK(a1, 0x40000000)
  srli  a1, a0, 31
  CHECK(a1, 0x00000001)
  srai  a1, a0, 1
  CHECK(a1, 0xc0000000)
  srai  a1, a0, 31
  CHECK(a1, 0xffffffff)
  TEST_NUM(3)
  li    a2, 33
  sll   a1, a0, a2
  CHECK(a1, 0x00000002)
  srl   a1, a0, a2
  CHECK(a1, 0x40000000)
  sra   a1, a0, a2
  CHECK(a1, 0xc0000000)
  TEST_NUM(4)
  li    a2, -1
  sll   a1, a0, a2
  CHECK(a1, 0x80000000)
  srl   a1, a0, a2
  CHECK(a1, 0x00000001)
  sra   a1, a0, a2
  CHECK(a1, 0xffffffff)
  TEST_NUM(5)
  li    a3, 0x7f00ff00
  srai  a1, a3, 8
  CHECK(a1, 0x007f00ff)
  li    a2, 0
  sra   a1, a3, a2
  CHECK(a1, 0x7f00ff00)
  PASS
