/* Control core: the access time-out (mtimeout, CSR 0x7c2). Testbench targets (core testbench
 * only): the register at 0x0200_7F04 answers 80 cycles after acceptance with 0xBAD0BAD0, the
 * one at 0x0200_7F00 never answers, and the AXI4 word at 0x4000_0F00 answers 100 cycles late.
 * With mtimeout = 50 each of these accesses ends with an access fault (mtval the address) and
 * the late answer is dropped: the next access to the same port gets its own answer. With
 * mtimeout = 0 the late register answer is taken. The handler (trap_skip.inc) skips the
 * faulting instruction. Expected values from the specification. */
#include "idscp_test.h"
#define CSR_MTIMEOUT 0x7c2
#define TB_NEVER 0x02007F00
#define TB_LATE 0x02007F04
#define AXI_LATE 0x40000F00
#define AXI_WORD 0x40000100
  .text
  .globl main
main:
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0

  TEST_NUM(1)
  csrr  a0, CSR_MTIMEOUT
  CHECK(a0, 1024)
  li    t0, 50
  csrw  CSR_MTIMEOUT, t0
  csrr  a0, CSR_MTIMEOUT
  CHECK(a0, 50)

  /* A register read that answers late: load access fault; the next read gets its own answer. */
  TEST_NUM(2)
  li    s0, TB_LATE
  li    a1, 0x1234
  lw    a1, 0(s0)
  CHECK(s1, 1)
  CHECK(a3, 5)
  CHECK_REG(a4, s0)
  CHECK(a1, 0x1234)
  li    s0, IDSCP_TB_IRQ
  lw    a1, 0(s0)
  CHECK(a1, 0)

  /* An AXI4 store whose B comes late: store access fault; the next store and load work. */
  TEST_NUM(3)
  li    s0, AXI_LATE
  li    t0, 0x11111111
  sw    t0, 0(s0)
  CHECK(s1, 2)
  CHECK(a3, 7)
  CHECK_REG(a4, s0)
  li    s0, AXI_WORD
  li    t0, 0x12345678
  sw    t0, 0(s0)
  lw    a1, 0(s0)
  CHECK(a1, 0x12345678)

  /* An AXI4 load whose R comes late: load access fault; the late R is not taken. */
  TEST_NUM(4)
  li    s0, AXI_LATE
  li    a1, 0x4321
  lw    a1, 0(s0)
  CHECK(s1, 3)
  CHECK(a3, 5)
  CHECK_REG(a4, s0)
  CHECK(a1, 0x4321)
  li    s0, AXI_WORD
  lw    a1, 0(s0)
  CHECK(a1, 0x12345678)

  /* Time-out disabled: the late register answer is the load's value. */
  TEST_NUM(5)
  csrw  CSR_MTIMEOUT, zero
  li    s0, TB_LATE
  lw    a1, 0(s0)
  CHECK(a1, 0xBAD0BAD0)
  CHECK(s1, 3)

  /* A register target that never answers. */
  TEST_NUM(6)
  li    t0, 50
  csrw  CSR_MTIMEOUT, t0
  li    s0, TB_NEVER
  lw    a1, 0(s0)
  CHECK(s1, 4)
  CHECK(a3, 5)
  CHECK_REG(a4, s0)
  PASS

#include "trap_skip.inc"
