/* Compute hart: FENCE and FENCE.I with nonzero reserved fields. The RISC-V unprivileged ISA
 * has implementations ignore the rs1 and rd fields of FENCE and the imm, rs1 and rd fields of
 * FENCE.I, and on the load-store unit page ("Routing") both carry no address. Each hart sets
 * s1 (x9) = 0x1234_5677 (misaligned as a word address) and runs, between stores and loads of
 * its scratch area and of its own DTCM words, 0x0FF4_800F (fence iorw, iorw with rs1 = x9)
 * and 0x0004_900F (fence.i with rs1 = x9), then the same with rd = x9 as well (0x0FF4_848F,
 * 0x0004_948F): no register may change, every load must return the value stored before the
 * fence, and s1 must still hold its value. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    a3, 0
  DTCM_SHARED(t1)
  slli  t0, tp, 4
  add   t1, t1, t0
  SCRATCH(a0)
  li    s1, 0x12345677
  li    a1, 0x0BADF00D
  li    a2, 0x5EED5EED
  TEST_NUM(1)
  sw    a1, 0(a0)
  sw    a2, 4(a0)
  sw    a1, 0(t1)
  .word 0x0FF4800F          /* fence iorw, iorw; rs1 = x9 */
  lw    a4, 0(a0)
  CHECK_REG(a4, a1)
  lw    a4, 0(t1)
  CHECK_REG(a4, a1)
  sw    a2, 8(a0)
  sw    a2, 4(t1)
  .word 0x0004900F          /* fence.i; rs1 = x9 */
  lw    a4, 8(a0)
  CHECK_REG(a4, a2)
  lw    a4, 4(t1)
  CHECK_REG(a4, a2)
  CHECK(s1, 0x12345677)
  TEST_NUM(2)
  /* Back to back, and with rd = x9 too. */
  sh    a1, 12(a0)
  .word 0x0FF4800F
  .word 0x0004900F
  lhu   a4, 12(a0)
  CHECK(a4, 0xF00D)
  sb    a2, 8(t1)
  .word 0x0FF4848F          /* fence iorw, iorw; rs1 = rd = x9 */
  lbu   a4, 8(t1)
  CHECK(a4, 0xED)
  .word 0x0004948F          /* fence.i; rs1 = rd = x9 */
  lw    a4, 4(a0)
  CHECK_REG(a4, a2)
  CHECK(s1, 0x12345677)
  TEST_NUM(3)
  /* No fence faulted. */
  CHECK(a3, 0)
  mv    ra, s0
  li    a0, 0
  ret

#include "trap_skip.inc"
