/* Compute hart: workload for the debug tests of the compute-core testbench (halt at reset
 * release, abstract register access, single step, triggers).
 *
 * main first copies s6 into s2, so a value that a debugger wrote into s6 before the hart's
 * first instruction shows in the commit stream. The loop then loads a word of the hart's
 * scratch area (the load trigger's target), stores it plus one to the next word (the store
 * trigger's target), increments s2 (the execute trigger's target) and counts its iterations
 * in s1, which is the only checked result. The trap handler accepts breakpoint exceptions
 * only (a trigger with the breakpoint action): it counts them in s3 and resumes after the
 * 4-byte instruction, so the skipped load, store or increment changes nothing that is
 * checked. Every other trap fails the test. */
#include "idscp_test.h"
#define LOOPS 600
  .option norvc
  .text
  .globl main
main:
  add   s2, zero, s6
  la    t0, dbg_trap
  csrw  mtvec, t0
  SCRATCH(s0)
  li    s1, 0
  li    s3, 0
  li    s4, LOOPS
  li    t3, 0x5a5a0000
  sw    t3, 0(s0)
1:
  lw    t4, 0(s0)
  addi  t4, t4, 1
  sw    t4, 4(s0)
  addi  s2, s2, 1
  addi  s1, s1, 1
  bne   s1, s4, 1b
  TEST_NUM(1)
  CHECK(s1, LOOPS)
  PASS

  .align 2
dbg_trap:
  csrr  t5, mcause
  li    t6, 3
  bne   t5, t6, 9f
  csrr  t5, mepc
  addi  t5, t5, 4
  csrw  mepc, t5
  addi  s3, s3, 1
  mret
9:
  j     __trap_default
