/* Compute hart: an interrupt to one hart while the others run. Every hart enables the machine
 * software interrupt and runs 3000 loop iterations; the testbench raises msip of one hart
 * only, once. The handler counts, clears the line through the hart's testbench interrupt
 * register, waits until mip shows it low and returns. Each hart checks its loop sum; the
 * testbench checks which harts took the interrupt. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, irq_handler
  csrw  mtvec, t0
  li    s1, 0
  li    t0, 8
  csrs  mie, t0
  csrsi mstatus, 8
  li    s2, 3000
  li    s3, 0
1:
  add   s3, s3, s2
  addi  s2, s2, -1
  bnez  s2, 1b
  csrci mstatus, 8
  TEST_NUM(1)
  CHECK(s3, 4501500)
  mv    ra, s0
  li    a0, 0
  ret

  .align 6
irq_handler:
  addi  s1, s1, 1
  li    t0, IDSCP_TB_IRQ
  slli  t1, tp, 2
  add   t0, t0, t1
  sw    zero, 0(t0)
2:
  csrr  t1, mip
  andi  t1, t1, 8
  bnez  t1, 2b
  mret
