/* Compute harts: divisions killed in their issue cycle. Every hart loops over a load of its
 * testbench interrupt register (a peripheral access: the testbench answers its first issue
 * with a replay and holds the result for the re-issue; it reads the lines, zero here), three
 * independent additions and a division, so that, with the hart alone ready (the others parked,
 * asleep or waiting at their divisions), the division issues in the cycle its load is in
 * writeback and the load's replay kills it at issue (the compute pipeline specification,
 * "Issue select"). A hart alone ready needs the divider free as well: with every hart dividing
 * back to back the divider is never free (four harts keep it busy), so every hart other than
 * hart 0 sleeps about SLEEP cycles before each iteration (WFI, woken by its own msip line,
 * which it asks the testbench to raise SLEEP cycles after its store; mstatus.MIE stays clear,
 * so no interrupt is taken), and hart 0 is often alone with the divider free while the others
 * still claim it between their sleeps. The testbench checks the claim order on every claim and
 * counts the divisions killed at issue (cmp_divissue requires one); each hart checks its sums. */
#include "idscp_test.h"
#define LOOPS 200
#define SLEEP 200     /* cycles, the testbench register's delay field (8 bits) */
#define MIP_MSIP 8
  .text
  .globl main
main:
  mv    s0, ra
  li    s1, IDSCP_TB_IRQ
  slli  t0, tp, 2
  add   s1, s1, t0
  li    a0, 1001
  li    a1, 7
  li    a2, 0
  li    a3, 0
  li    s2, LOOPS
  li    s3, (SLEEP << 8) | IDSCP_TB_IRQ_MSIP
  TEST_NUM(1)
  beqz  tp, 1f
  li    t1, MIP_MSIP
  csrs  mie, t1
1:
  beqz  tp, 3f
  /* Harts other than 0: sleep until msip rises, then clear it and wait until mip.MSIP reads
   * clear, so that the next WFI waits and the load below reads zero lines. */
  sw    s3, 0(s1)
  wfi
  sw    zero, 0(s1)
2:
  csrr  t1, mip
  andi  t1, t1, MIP_MSIP
  bnez  t1, 2b
3:
  lw    t0, 0(s1)
  addi  a4, a4, 1
  addi  a5, a5, 1
  addi  a6, a6, 1
  div   t1, a0, a1
  add   a2, a2, t1
  add   a3, a3, t0
  addi  s2, s2, -1
  bnez  s2, 1b
  CHECK(a2, 143 * LOOPS)
  TEST_NUM(2)
  CHECK(a3, 0)
  mv    ra, s0
  li    a0, 0
  ret
