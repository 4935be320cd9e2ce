/* Control core: load and store address-misaligned exceptions (the cores do not split
 * misaligned accesses), with mtval = the address, plus the WARL fields that QEMU implements
 * differently from the specification (mepc bit 0, unimplemented mie bits). Not compared
 * with QEMU, which performs misaligned accesses in RAM and keeps mepc bit 0. */
#include "idscp_test.h"
  .text
  .globl main
main:
  mv    s0, ra
  la    a0, trap_skip
  csrw  mtvec, a0
  li    s1, 0
  TEST_NUM(4)
  SCRATCH(a1)
  addi  a2, a1, 1
  lw    a0, 0(a2)
  CHECK(a3, 4)
  CHECK_REG(a4, a2)
  lh    a0, 0(a2)
  CHECK(a3, 4)
  addi  a2, a1, 2
  sw    a0, 0(a2)
  CHECK(a3, 6)
  CHECK_REG(a4, a2)
  addi  a2, a1, 3
  sh    a0, 0(a2)
  CHECK(a3, 6)
  lhu   a0, 0(a2)
  CHECK(a3, 4)
  CHECK(s1, 5)
  TEST_NUM(10)
  li    a0, 0x12345679
  csrw  mepc, a0
  csrr  a1, mepc
  CHECK(a1, 0x12345678)
  li    a0, -1
  csrw  mie, a0
  csrr  a1, mie
#ifdef IDSCP_CMP
  CHECK(a1, 0x20888)
#else
  CHECK(a1, 0x10888)
#endif
  csrw  mie, zero
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
