/* Control core: uncorrectable ECC errors (poison). The testbench marks IDSCP_POISON_DTCM0,
 * IDSCP_POISON_DTCM1 and IDSCP_POISON_ITCM as holding double-bit errors (+poison=). A load
 * of a poisoned word faults (cause 5); a partial store (read-modify-write) faults (cause 7);
 * a full store of a DTCM word replaces it and clears the error; a 32-bit store into a 64-bit
 * ITCM word is partial; a fetch from a poisoned ITCM word faults (cause 1); and a fetch from
 * the DTCM (not fetchable by the control core) faults. */
#include "idscp_test.h"
#define FAULTS(cause, addr) \
  CHECK(a3, cause);         \
  CHECK_REG(a4, addr);      \
  li a3, 0
  .text
  .globl main
main:
  mv    s0, ra
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    a3, 0
  TEST_NUM(1)
  li    a2, IDSCP_POISON_DTCM0
  lw    a0, 0(a2)
  FAULTS(5, a2)
  lbu   a0, 1(a2)
  addi  a5, a2, 1
  FAULTS(5, a5)
  sb    a0, 1(a2)
  addi  a5, a2, 1
  FAULTS(7, a5)
  li    a0, 0x600df00d
  sw    a0, 0(a2)
  CHECK(a3, 0)
  lw    a1, 0(a2)
  CHECK_REG(a1, a0)
  lbu   a1, 3(a2)
  CHECK(a1, 0x60)
  TEST_NUM(2)
  li    a2, IDSCP_POISON_DTCM1
  lh    a0, 2(a2)
  addi  a5, a2, 2
  FAULTS(5, a5)
  lw    a0, 4(a2)
  CHECK(a3, 0)
  TEST_NUM(3)
  li    a2, IDSCP_POISON_ITCM
  lw    a0, 4(a2)
  addi  a5, a2, 4
  FAULTS(5, a5)
  sw    a0, 0(a2)
  FAULTS(7, a2)
  jalr  ra, 0(a2)
  FAULTS(1, a2)
  lw    a0, 8(a2)
  CHECK(a3, 0)
  TEST_NUM(4)
  SCRATCH(a2)
  jalr  ra, 0(a2)
  FAULTS(1, a2)
  TEST_NUM(5)
  CHECK(s1, 8)
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
