/* Compute harts: every hart mispredicts in the same few cycles. The harts meet at a barrier
 * (an AMO counter in the memory window; the number of harts is that of the configuration,
 * found from the DTCM size: four in server-main, two in bringup-min), then run the same loop
 * in step: each iteration jumps through a JALR whose target alternates between two blocks,
 * which the BTB (last target) always predicts wrong, so every hart takes one mispredict per
 * iteration and the harts' mispredicts reach EX in consecutive cycles. The testbench counts
 * the cycles in which every running hart had an EX redirect within the last NumHarts cycles
 * and fails the test below its minimum. The sum checks that each block ran as often as
 * expected on every hart (a mispredict flushed only its own hart). Compared with the reference
 * model only (QEMU runs one hart, which would wait at the barrier forever). */
#include "idscp_test.h"
#define ITERS 300
  .text
  .globl main
main:
  mv    s11, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  /* The configuration's hart count: 2 when the shared DTCM starts at 0x0010_0400. */
  DTCM_SHARED(t3)
  li    s2, 4
  li    t4, 0x00100400
  bne   t3, t4, 1f
  li    s2, 2
1:
  la    t3, mp_count
  li    t4, 1
  amoadd.w zero, t4, (t3)
2:
  lw    t4, 0(t3)
  blt   t4, s2, 2b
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
#include "trap_skip.inc"
  .section .data
  .align 2
mp_count:
  .word 0
