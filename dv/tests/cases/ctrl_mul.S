/* Control core: M extension, including division by zero and signed overflow. */
#include "idscp_test.h"
  .text
  .globl main
main:
  li    a0, 0x12345678
  li    a1, 0x9abcdef0
  TEST_NUM(1)
  mul   a2, a0, a1
  CHECK(a2, 0x242d2080)
  mulh  a2, a0, a1
  CHECK(a2, 0xf8cc93d6)
  mulhu a2, a0, a1
  CHECK(a2, 0x0b00ea4e)
  mulhsu a2, a1, a0
  CHECK(a2, 0xf8cc93d6)
  mulhsu a2, a0, a1
  CHECK(a2, 0x0b00ea4e)
  TEST_NUM(2)
  li    a3, -7
  li    a4, 2
  div   a2, a3, a4
  CHECK(a2, -3)
  rem   a2, a3, a4
  CHECK(a2, -1)
  divu  a2, a3, a4
  CHECK(a2, 0x7ffffffc)
  remu  a2, a3, a4
  CHECK(a2, 1)
  TEST_NUM(3)
  div   a2, a3, zero
  CHECK(a2, -1)
  divu  a2, a3, zero
  CHECK(a2, 0xffffffff)
  rem   a2, a3, zero
  CHECK(a2, -7)
  remu  a2, a3, zero
  CHECK(a2, -7)
  TEST_NUM(4)
  li    a3, 0x80000000
  li    a4, -1
  div   a2, a3, a4
  CHECK(a2, 0x80000000)
  rem   a2, a3, a4
  CHECK(a2, 0)
  mulh  a2, a3, a3
  CHECK(a2, 0x40000000)
  mul   a2, a4, a4
  CHECK(a2, 1)
  mulhu a2, a4, a4
  CHECK(a2, 0xfffffffe)
  TEST_NUM(5)
  /* Back-to-back dependent multiply and divide. */
  li    a0, 3
  mul   a1, a0, a0
  mul   a1, a1, a0
  divu  a2, a1, a0
  div   a2, a2, a0
  CHECK(a2, 3)
  remu  a5, a1, a2
  CHECK(a5, 0)
  PASS
