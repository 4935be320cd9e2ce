/* Control core: JAL, JALR (bit 0 of the target cleared, rd = rs1), C.J, C.JAL, C.JR, C.JALR
 * and their link values. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  TEST_NUM(1)
  jal   a0, 1f
r1:
  j     test_fail
1:
  la    a1, r1
  CHECK_REG(a0, a1)
  TEST_NUM(2)
  la    a1, 2f
  addi  a1, a1, 1
  jalr  a2, 0(a1)
r2:
  j     test_fail
2:
  la    a3, r2
  CHECK_REG(a2, a3)
  TEST_NUM(3)
  la    a1, 3f
  jalr  a1, 0(a1)
r3:
  j     test_fail
3:
  la    a3, r3
  CHECK_REG(a1, a3)
  TEST_NUM(4)
  la    a1, 5f
  jalr  a2, -4(a1)
  j     test_fail
  nop
  .option push
  .option norvc
4:
  j     6f
  .option pop
5:
  j     test_fail
6:
  TEST_NUM(5)
  .option push
  .option rvc
  c.j   7f
  j     test_fail
7:
  c.jal 8f
r5:
  j     test_fail
8:
  la    a3, r5
  CHECK_REG(ra, a3)
  TEST_NUM(6)
  la    a4, 9f
  c.jr  a4
  j     test_fail
9:
  la    a4, 10f
  c.jalr a4
r6:
  j     test_fail
10:
  la    a3, r6
  CHECK_REG(ra, a3)
  .option pop
  TEST_NUM(7)
  call  leaf
  CHECK(a0, 42)
  mv    ra, s0
  li    a0, 0
  ret
leaf:
  li    a0, 42
  ret
