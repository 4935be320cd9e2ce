/* Compute harts: fairness of the shared divider. Hart 0 issues 48 independent divisions back
 * to back, so that its next division is at the head of its fetch buffer whenever the divider
 * is freed. Hart 1 waits a little, then issues one division and measures with mcycle the
 * cycles until it can read the result. Harts 2 and 3 run an ALU loop meanwhile, which keeps
 * the issue arbiter moving. The divider serves a waiting hart before the last owner claims it
 * again, so hart 1 waits for at most one division of each other hart: the bound checked here
 * (400 cycles) is far below the 48 divisions of hart 0 (more than 1,600 cycles). */
#include "idscp_test.h"
  .text
  .globl main
main:
  li    a0, 1000
  li    a1, 7
  TEST_NUM(1)
  beqz  tp, hart_div
  li    t0, 1
  beq   tp, t0, hart_wait
  /* Harts 2 and 3: ALU loop of about 2,000 issue slots. */
  li    t1, 700
1:
  addi  t1, t1, -1
  addi  t3, t3, 1
  bnez  t1, 1b
  li    a0, 0
  ret
hart_div:
  .rept 48
  div   a2, a0, a1
  .endr
  CHECK(a2, 142)
  li    a0, 0
  ret
hart_wait:
  /* Let hart 0 own the divider first. */
  li    t1, 40
1:
  addi  t1, t1, -1
  bnez  t1, 1b
  csrr  t3, mcycle
  div   a3, a0, a1
  csrr  t4, mcycle
  CHECK(a3, 142)
  TEST_NUM(2)
  sub   t5, t4, t3
  li    t6, 400
  bgeu  t5, t6, test_fail
  li    a0, 0
  ret
