/* Compute hart: the TCM firewall and the memory map as a compute hart sees it. ITCM reads
 * are allowed, ITCM writes fault; any access to the control core's private DTCM window
 * faults; the DTCM above it is read and written; AMOs and LR outside the DTCM and the memory
 * window fault; fetch from the DTCM and the device window faults; unmapped addresses fault.
 * Not compared with QEMU (it has no firewall). */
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
  li    a2, 0x00000010
  lw    a0, 0(a2)
  CHECK(a3, 0)
  sw    a0, 0(a2)
  FAULTS(7, a2)
  sb    a0, 1(a2)
  addi  a2, a2, 1
  FAULTS(7, a2)
  TEST_NUM(2)
  li    a2, 0x00100000
  lw    a0, 0(a2)
  FAULTS(5, a2)
  li    a2, 0x001003fc
  sw    a0, 0(a2)
  FAULTS(7, a2)
  lbu   a0, 3(a2)
  addi  a2, a2, 3
  FAULTS(5, a2)
  li    a2, 0x00100200
  amoadd.w a0, a0, (a2)
  FAULTS(7, a2)
  lr.w  a0, (a2)
  FAULTS(5, a2)
  TEST_NUM(3)
  DTCM_SHARED(a2)
  slli  t0, tp, 4
  add   a2, a2, t0
  li    a0, 0x5a5a1234
  sw    a0, 0(a2)
  lw    a1, 0(a2)
  CHECK_REG(a1, a0)
  CHECK(a3, 0)
  TEST_NUM(4)
  li    a2, 0x00000020
  amoswap.w a0, a0, (a2)
  FAULTS(7, a2)
  lr.w  a0, (a2)
  FAULTS(5, a2)
  li    a2, 0x40000000
  amoor.w a0, a0, (a2)
  FAULTS(7, a2)
  TEST_NUM(5)
  li    a2, 0x00100400
  jalr  ra, 0(a2)
  FAULTS(1, a2)
  li    a2, 0x40000000
  jalr  ra, 0(a2)
  FAULTS(1, a2)
  TEST_NUM(6)
  li    a2, 0x00200000
  lw    a0, 0(a2)
  FAULTS(5, a2)
  li    a2, 0x01000000
  sw    a0, 0(a2)
  FAULTS(7, a2)
  li    a2, 0x30000000
  lhu   a0, 2(a2)
  addi  a2, a2, 2
  FAULTS(5, a2)
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
