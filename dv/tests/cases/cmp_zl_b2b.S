/* Compute hart: memory operations issued back to back. Independent loads and stores in
 * consecutive instructions, a load right behind a store to the same word, and, right behind a
 * memory operation whose response flushes the hart, a younger memory operation that must have
 * no effect: behind an access fault (a load from an unmapped address, a store to the ITCM)
 * the trap handler resumes at a recovery label past the younger store or AMO, so a younger
 * operation that was performed anyway shows in memory; behind FENCE.I and behind a device-
 * window load (replayed at its first issue) the younger AMO is executed again after the
 * flush and must add exactly once. Expected values follow from the ISA and the memory map of
 * the architecture specification; the _one_hart lines run a hart alone, where the operations
 * are in MEM and WB together. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, zl_trap
  csrw  mtvec, t0
  li    s1, 0
  SCRATCH(s4)
  li    s3, 0x30000000        /* unmapped */
  TEST_NUM(1)
  li    a0, 0x11223344
  li    a1, 0x55667788
  sw    a0, 0(s4)
  sw    a1, 4(s4)
  lw    a2, 0(s4)
  lw    a3, 4(s4)
  CHECK(a2, 0x11223344)
  CHECK(a3, 0x55667788)
  TEST_NUM(2)
  sw    a1, 8(s4)
  lw    a4, 8(s4)
  sh    a0, 8(s4)
  lw    a5, 8(s4)
  CHECK(a4, 0x55667788)
  CHECK(a5, 0x55663344)
  TEST_NUM(3)
  /* A faulting load, then a store to a word that must keep its value. */
  li    t0, 0x0badf00d
  sw    t0, 12(s4)
  la    s2, 1f
  lw    a0, 0(s3)
  sw    a1, 12(s4)
  j     test_fail
1:
  lw    t1, 12(s4)
  CHECK(t1, 0x0badf00d)
  CHECK(s1, 1)
  CHECK(a6, 5)
  CHECK_REG(a7, s3)
  TEST_NUM(4)
  /* A faulting load, then an AMO that must not add. */
  li    t0, 100
  sw    t0, 16(s4)
  addi  a2, s4, 16
  li    a3, 7
  la    s2, 2f
  lw    a0, 4(s3)
  amoadd.w a4, a3, (a2)
  j     test_fail
2:
  lw    t1, 16(s4)
  CHECK(t1, 100)
  CHECK(s1, 2)
  TEST_NUM(5)
  /* A faulting store (the ITCM is read-only for a compute hart), then a load that must not
   * write its register and a store that must not be performed. */
  li    a5, 0x5a5a5a5a
  li    t0, 0x00000010
  la    s2, 3f
  sw    a1, 0(t0)
  lw    a5, 12(s4)
  sw    a1, 12(s4)
  j     test_fail
3:
  CHECK(a5, 0x5a5a5a5a)
  lw    t1, 12(s4)
  CHECK(t1, 0x0badf00d)
  CHECK(s1, 3)
  CHECK(a6, 7)
  TEST_NUM(6)
  /* FENCE.I completes with a flush: the AMO right behind it adds once. */
  fence.i
  amoadd.w a4, a3, (a2)
  lw    t1, 16(s4)
  CHECK(t1, 107)
  CHECK(a4, 100)
  TEST_NUM(7)
  /* A device-window load replays at its first issue: the AMO right behind it adds once. */
  li    t0, 0x40000100
  lw    a0, 0(t0)
  amoadd.w a4, a3, (a2)
  lw    t1, 16(s4)
  CHECK(t1, 114)
  CHECK(a4, 107)
  TEST_NUM(8)
  /* A misaligned load (its exception is known before the request), then a store. */
  la    s2, 4f
  lw    a0, 2(s4)
  sw    a3, 12(s4)
  j     test_fail
4:
  lw    t1, 12(s4)
  CHECK(t1, 0x0badf00d)
  CHECK(s1, 4)
  CHECK(a6, 4)
  mv    ra, s0
  li    a0, 0
  ret

/* Trap handler: records mcause in a6 and mtval in a7, counts traps in s1 and resumes at the
 * recovery label in s2. */
  .align 6
zl_trap:
  csrr  a6, mcause
  csrr  a7, mtval
  addi  s1, s1, 1
  csrw  mepc, s2
  mret
