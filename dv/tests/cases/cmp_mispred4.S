/* Compute harts: every hart mispredicts in the same few cycles. Each hart enables the machine
 * software interrupt in mie (mstatus.MIE stays clear, so no interrupt is taken) and waits in
 * WFI; the testbench (+test=cmp_mispred4) raises msip of every running hart in one cycle once
 * all of them sleep, so they wake together and issue in step. Then each runs the same loop:
 * a JALR whose target alternates between two blocks, which the BTB (last target) always
 * predicts wrong, so every hart takes one mispredict per iteration and the harts' mispredicts
 * reach EX in consecutive cycles. The testbench counts the cycles in which every running hart
 * had an EX redirect within the last NumHarts cycles and fails the test below its minimum.
 * The sum checks that each block ran as often as expected on every hart (each mispredict
 * flushed its own hart only). Compared with the reference model only (QEMU has no testbench
 * interrupt register to end the WFI). */
#include "idscp_test.h"
#define ITERS 300
  .text
  .globl main
main:
  mv    s11, ra
  li    t0, 8
  csrs  mie, t0
  wfi
  la    t3, 5f
  la    t4, 6f
  li    s3, ITERS
  li    s4, 0
  .align 3
3:
  mv    t5, t3
  mv    t3, t4
  mv    t4, t5
  jr    t3
5:
  addi  s4, s4, 1
  j     7f
6:
  addi  s4, s4, 2
7:
  addi  s3, s3, -1
  bnez  s3, 3b
  TEST_NUM(1)
  CHECK(s4, 3 * ITERS / 2)
  mv    ra, s11
  li    a0, 0
  ret
