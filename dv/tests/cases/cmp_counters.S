/* Compute hart: writes of one half of minstret. A write takes precedence over the increment
 * of the writing instruction's retirement, and carries nothing into the other half: the next
 * instruction reads the value written. Every later retirement counts one. */
#include "idscp_test.h"
  .text
  .globl main
main:
  TEST_NUM(1)
  li    t0, 7
  li    t1, -1
  li    t3, 3
  csrw  minstreth, t0
  csrw  minstret, t1
  csrw  minstret, t3
  csrr  a0, minstreth
  csrr  a1, minstret
  CHECK(a0, 7)
  TEST_NUM(2)
  CHECK(a1, 4)
  TEST_NUM(3)
  li    t1, -1
  li    t4, 9
  csrw  minstret, t1
  csrw  minstreth, t4
  csrr  a2, minstret
  csrr  a3, minstreth
  CHECK(a2, 0xffffffff)
  TEST_NUM(4)
  CHECK(a3, 10)
  TEST_NUM(5)
  li    t0, 2
  csrw  minstreth, t0
  csrr  a4, minstreth
  CHECK(a4, 2)
  li    a0, 0
  ret
