/* Compute harts: divider kills while other harts wait for the divider. Hart 0 runs divisions
 * back to back and asks the testbench for a software interrupt 40 cycles ahead, 24 times;
 * the interrupt is taken on the next instruction of hart 0 that reaches writeback, which is
 * mostly one of its divisions, claimed while the other harts wait: that kills the division
 * and frees the divider (the compute pipeline specification, "Multiplier and divider"). The
 * other harts run divisions back to back meanwhile. The testbench checks the fairness rule of
 * "Issue select" on every claim (a waiting hart is served before the killed owner claims
 * again) and counts the kills that happened while another hart waited; each hart checks its
 * quotients and hart 0 its interrupt count. */
#include "idscp_test.h"
#define IRQS 24
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, dk_handler
  csrw  mtvec, t0
  li    s1, 0
  li    a0, 1000
  li    a1, 7
  li    a2, 0
  li    a3, 0
  TEST_NUM(1)
  bnez  tp, dk_waiter
  li    t0, 8
  csrs  mie, t0
  csrsi mstatus, 8
  li    s2, IRQS
  li    s3, 0
  li    t0, IDSCP_TB_IRQ
  li    t1, (40 << 8) | IDSCP_TB_IRQ_MSIP
1:
  sw    t1, 0(t0)
  .rept 6
  div   a2, a0, a1
  .endr
  add   s3, s3, a2
  addi  s2, s2, -1
  bnez  s2, 1b
  csrci mstatus, 8
  CHECK(s3, 142 * IRQS)
  TEST_NUM(2)
  CHECK(s1, IRQS)
  mv    ra, s0
  li    a0, 0
  ret

dk_waiter:
  .rept 40
  div   a3, a0, a1
  .endr
  CHECK(a3, 142)
  mv    ra, s0
  li    a0, 0
  ret

/* Software interrupt of hart 0: count, clear the line, wait until mip shows it low. */
  .align 6
dk_handler:
  addi  s1, s1, 1
  li    t4, IDSCP_TB_IRQ
  sw    zero, 0(t4)
2:
  csrr  t4, mip
  andi  t4, t4, 8
  bnez  t4, 2b
  mret
