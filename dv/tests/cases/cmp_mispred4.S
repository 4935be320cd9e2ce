/* Compute harts: every hart mispredicts in the same few cycles, on purpose and again and
 * again. Each hart runs its own code (hart h's loop at its own 256-byte block, with its own
 * registers and its own increments), in MP_ROUNDS rounds. A round starts in step: the hart
 * clears its msip line in the testbench interrupt register, waits until mip.MSIP reads clear,
 * and waits in WFI with the software interrupt enabled in mie (mstatus.MIE stays clear, so no
 * interrupt is taken); the testbench (+test=cmp_mispred4) raises msip of every running hart in
 * one cycle once all of them sleep, so they all leave the WFI in the same cycle. Then each
 * runs MP_ITERS iterations of a loop whose JALR target alternates between two blocks, which
 * the BTB (last target) always predicts wrong: one mispredict per iteration and hart, and the
 * harts' mispredicts reach EX in consecutive cycles until the harts drift apart; the next
 * round aligns them again.
 *
 * The loops of all harts have the same instruction sizes and the same offsets inside their
 * 256-byte blocks, so that they index the BTB as one shared loop would (the hart in the top
 * index bits keeps them apart) and take the same cycles. The testbench counts the cycles in
 * which every running hart had an EX redirect within the last NumHarts cycles and fails the
 * test below its minimum. Each hart's sum checks that each block ran as often as the
 * alternation gives (MP_ROUNDS * MP_ITERS / 2 times each, worked out by hand below), so a
 * mispredict that flushed another hart's instructions shows here and in the retirement
 * comparison with the reference model. Compared with the reference model only (QEMU has no
 * testbench interrupt register to end the WFI). */
#include "idscp_test.h"
#define MP_ROUNDS 16
#define MP_ITERS  6
#define MIP_MSIP  8

/* Hart h's rounds. ta/tb: the two JALR targets (swapped every iteration), tx: swap scratch,
 * cnt: iterations left (x12-x15, so that BNEZ is compressed on every hart), sum: the checked
 * sum, rnd: rounds left. Block A adds 1, block B adds inc. */
.macro MP_HART h, ta, tb, tx, cnt, sum, rnd, inc
mp_hart\h:
  TEST_NUM(\h + 1)
  li    \rnd, MP_ROUNDS
  li    \sum, 0
  la    \ta, mp_a\h
  la    \tb, mp_b\h
mp_round\h:
  /* Clear this hart's msip and wait until the core's registered line is low, so that the WFI
   * waits for the next raise. */
  li    t1, IDSCP_TB_IRQ
  sw    zero, 4 * \h(t1)
1:
  csrr  t1, mip
  andi  t1, t1, MIP_MSIP
  bnez  t1, 1b
  wfi
  li    \cnt, MP_ITERS
  j     mp_loop\h
  .balign 256
mp_loop\h:
  mv    \tx, \ta
  mv    \ta, \tb
  mv    \tb, \tx
  jr    \ta
mp_a\h:
  addi  \sum, \sum, 1
  j     mp_next\h
mp_b\h:
  addi  \sum, \sum, \inc
mp_next\h:
  addi  \cnt, \cnt, -1
  bnez  \cnt, mp_loop\h
  addi  \rnd, \rnd, -1
  bnez  \rnd, mp_round\h
  /* Every iteration of a round alternates, and MP_ITERS is even: each block ran
   * MP_ROUNDS * MP_ITERS / 2 times. */
  CHECK(\sum, MP_ROUNDS * MP_ITERS / 2 * (1 + \inc))
  j     mp_done
.endm

  .text
  .globl main
main:
  li    t1, MIP_MSIP
  csrs  mie, t1
  beqz  tp, mp_hart0
  li    t1, 1
  beq   tp, t1, mp_hart1
  li    t1, 2
  beq   tp, t1, mp_hart2
  j     mp_hart3

  .balign 256
  MP_HART 0, t3, t4, t5, a2, s2, s0, 2
  .balign 256
  MP_HART 1, t6, s3, s4, a3, s5, s1, 3
  .balign 256
  MP_HART 2, s6, s7, s8, a4, s9, a0, 4
  .balign 256
  MP_HART 3, s10, s11, a6, a5, a7, a1, 5

mp_done:
  /* The last raise leaves msip high: disable it so that the end-of-test WFI sleeps. */
  li    t1, MIP_MSIP
  csrc  mie, t1
  PASS
