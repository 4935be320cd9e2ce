/* Control core: every synchronous trap cause with its mcause, mtval and mepc: illegal
 * instruction, EBREAK and C.EBREAK (breakpoint, mtval = pc), ECALL from M and from U, load and store
 * access fault (unmapped address), instruction access fault
 * (jump to an unmapped address), MRET to user mode and MRET's mstatus
 * update. The handler (trap_skip.inc) leaves cause/tval/epc in a3/a4/a5 and counts in s1. */
#include "idscp_test.h"
#define EXPECT(cause, tval)  \
  CHECK(a3, cause);          \
  CHECK(a4, tval)
  .text
  .globl main
main:
  mv    s0, ra
  la    a0, trap_skip
  csrw  mtvec, a0
  li    s1, 0
  TEST_NUM(1)
1:
  .word 0xffffffff
  EXPECT(2, 0xffffffff)
  la    a0, 1b
  CHECK_REG(a5, a0)
  TEST_NUM(2)
2:
  ebreak
  la    a0, 2b
  CHECK(a3, 3)
  CHECK_REG(a4, a0)
  CHECK_REG(a5, a0)
  .option push
  .option rvc
3:
  c.ebreak
  .option pop
  la    a0, 3b
  CHECK_REG(a4, a0)
  CHECK_REG(a5, a0)
  TEST_NUM(3)
4:
  ecall
  la    a0, 4b
  EXPECT(11, 0)
  CHECK_REG(a5, a0)
  TEST_NUM(5)
  li    a2, 0x00200000
  lw    a0, 0(a2)
  EXPECT(5, 0x00200000)
  li    a2, 0x00300004
  sw    a0, 0(a2)
  EXPECT(7, 0x00300004)
  li    a2, 0x10000000
  lbu   a0, 3(a2)
  EXPECT(5, 0x10000003)
  TEST_NUM(6)
  li    a2, 0x00200000
  jalr  ra, 0(a2)
  EXPECT(1, 0x00200000)
  CHECK(a5, 0x00200000)
  TEST_NUM(7)
  PMP_ALLOW_ALL
  /* MRET to user mode, ECALL from U returns to M. */
  la    a0, 5f
  csrw  mepc, a0
  li    a0, 0x1800
  csrc  mstatus, a0
  li    a0, 0x80
  csrs  mstatus, a0
  mret
5:
  ecall
  EXPECT(8, 0)
  csrr  a0, mstatus
  andi  a0, a0, 0x88
  CHECK(a0, 0x88)
  csrci mstatus, 8
  TEST_NUM(8)
  /* MRET in machine mode to machine mode with MPIE = 0: MIE becomes 0, MPIE 1. */
  la    a0, 6f
  csrw  mepc, a0
  li    a0, 0x1800
  csrs  mstatus, a0
  li    a0, 0x88
  csrc  mstatus, a0
  mret
6:
  csrr  a0, mstatus
  li    a1, 0x1888
  and   a0, a0, a1
  CHECK(a0, 0x0080)
  TEST_NUM(9)
  CHECK(s1, 9)
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
