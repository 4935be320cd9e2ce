/* Control core (and compute harts, cmp_axi.S): AXI4 accesses. Loads and stores of every size in the memory window
 * and the device window (single beats), and AXI4 error responses: the testbench answers
 * SLVERR for the word at IDSCP_AXIERR_ADDR (+axierr=); on the control core a load gets a load
 * access fault and a store, which waits for B, a store access fault; on a compute hart the
 * memory window is cached and write-through, so the store's error is imprecise. */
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
#ifdef IDSCP_CMP
  SCRATCH(a2)
#else
  li    a2, 0x80000200
#endif
  li    a0, 0x12345678
  sw    a0, 0(a2)
  lw    a1, 0(a2)
  CHECK_REG(a1, a0)
  sb    zero, 1(a2)
  lh    a1, 0(a2)
  CHECK(a1, 0x0078)
  sh    a0, 2(a2)
  lw    a1, 0(a2)
  CHECK(a1, 0x56780078)
  lb    a1, 2(a2)
  CHECK(a1, 0x78)
  lbu   a1, 3(a2)
  CHECK(a1, 0x56)
  TEST_NUM(2)
  li    a2, 0x40000100
  slli  t0, tp, 4
  add   a2, a2, t0
  li    a0, 0xcafe0001
  sw    a0, 0(a2)
  lw    a1, 0(a2)
  CHECK_REG(a1, a0)
  sh    zero, 0(a2)
  lhu   a1, 2(a2)
  CHECK(a1, 0xcafe)
  lw    a1, 0(a2)
  CHECK(a1, 0xcafe0000)
  TEST_NUM(3)
#ifdef IDSCP_CMP
  li    a2, IDSCP_AXIERR_ADDR_CMP
#else
  li    a2, IDSCP_AXIERR_ADDR
#endif
  lw    a0, 0(a2)
  FAULTS(5, a2)
  sw    a0, 0(a2)
#ifdef IDSCP_CMP
  /* Compute harts: a write-through error is imprecise, the store retires. */
  CHECK(a3, 0)
#else
  FAULTS(7, a2)
#endif
  lhu   a0, 2(a2)
  addi  a5, a2, 2
  FAULTS(5, a5)
  lw    a0, 4(a2)
  CHECK(a3, 0)
  TEST_NUM(4)
#ifdef IDSCP_CMP
  CHECK(s1, 2)
#else
  CHECK(s1, 3)
#endif
  mv    ra, s0
  li    a0, 0
  ret
#include "trap_skip.inc"
