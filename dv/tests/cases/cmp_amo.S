/* Compute hart: A extension in the memory window (performed in the data cache): every AMO,
 * with aq/rl variants, LR/SC success, SC failure without a reservation and to another
 * address, SC clearing the reservation, and AMO min/max at the signed/unsigned boundaries.
 * The DTCM version of the same checks is cmp_amo_tcm.S. */
#include "idscp_test.h"
  .text
  .globl main
main:
#ifndef AMO_BASE_TCM
  SCRATCH(s0)
#else
  la    t0, trap_skip
  csrw  mtvec, t0
  DTCM_SHARED(s0)
  slli  t0, tp, 6
  add   s0, s0, t0
#endif
  TEST_NUM(1)
  li    a0, 10
  sw    a0, 0(s0)
  li    a1, 5
  amoadd.w a2, a1, (s0)
  CHECK(a2, 10)
  lw    a3, 0(s0)
  CHECK(a3, 15)
  amoswap.w a2, a0, (s0)
  CHECK(a2, 15)
  amoswap.w.aq a2, a1, (s0)
  CHECK(a2, 10)
  TEST_NUM(2)
  li    a0, 0x0ff0
  sw    a0, 4(s0)
  addi  s1, s0, 4
  li    a1, 0x00ff
  amoxor.w a2, a1, (s1)
  CHECK(a2, 0x0ff0)
  amoand.w.rl a2, a1, (s1)
  CHECK(a2, 0x0f0f)
  amoor.w.aqrl a2, a0, (s1)
  CHECK(a2, 0x000f)
  lw    a3, 0(s1)
  CHECK(a3, 0x0fff)
  TEST_NUM(3)
  li    a0, -2
  sw    a0, 8(s0)
  addi  s1, s0, 8
  li    a1, 3
  amomin.w a2, a1, (s1)
  CHECK(a2, -2)
  lw    a3, 0(s1)
  CHECK(a3, -2)
  amomax.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(a3, 3)
  li    a1, 0x80000000
  amominu.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(a3, 3)
  amomaxu.w a2, a1, (s1)
  lw    a3, 0(s1)
  CHECK(a3, 0x80000000)
  amomin.w a2, a0, (s1)
  lw    a3, 0(s1)
  CHECK(a3, 0x80000000)
  TEST_NUM(4)
  addi  s1, s0, 12
  li    a0, 100
  sw    a0, 0(s1)
  lr.w  a2, (s1)
  CHECK(a2, 100)
  addi  a2, a2, 1
  sc.w  a3, a2, (s1)
  CHECK(a3, 0)
  lw    a4, 0(s1)
  CHECK(a4, 101)
  TEST_NUM(5)
  /* The reservation is gone after an SC. */
  sc.w  a3, a0, (s1)
  CHECK(a3, 1)
  lw    a4, 0(s1)
  CHECK(a4, 101)
  TEST_NUM(6)
  /* SC to an address other than the reservation fails. */
  lr.w  a2, (s1)
  addi  a5, s0, 16
  sc.w  a3, a0, (a5)
  CHECK(a3, 1)
  TEST_NUM(7)
  /* An LR/SC increment loop. */
  li    a5, 8
1:
  lr.w.aq a2, (s1)
  addi  a2, a2, 2
  sc.w.rl a3, a2, (s1)
  bnez  a3, 1b
  addi  a5, a5, -1
  bnez  a5, 1b
  lw    a4, 0(s1)
  CHECK(a4, 117)
  PASS
#ifdef AMO_BASE_TCM
#include "trap_skip.inc"
#endif
