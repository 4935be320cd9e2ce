/* Control core: the access time-out (mtimeout, CSR 0x7c2). Testbench targets (core testbench
 * only): the register at 0x0200_7F04 answers 80 cycles after acceptance with 0xBAD0BAD0, the
 * one at 0x0200_7F08 40 cycles after with 0x0F080F08, the one at 0x0200_7F00 never answers,
 * 0x0200_7300 is a scratch register, and the AXI4 word at 0x4000_0F00 answers 100 cycles late.
 * With mtimeout = 50 each late or dead access ends with an access fault (mtval the address) and
 * the late answer is dropped: the next access gets its own answer, also when the late answer
 * comes while it waits. A register access abandoned by time-out leaves its tag owed and the
 * next one proceeds with another tag: after each of three dead-target reads the scratch
 * register still works; after the fourth every tag is owed and the next register access times
 * out before it is sent. With mtimeout = 0 the late register answer is taken. The handler
 * (trap_skip.inc) skips the faulting instruction. Expected values from the specification. */
#include "idscp_test.h"
#define CSR_MTIMEOUT 0x7c2
#define TB_NEVER 0x02007F00
#define TB_LATE 0x02007F04
#define TB_SLOW 0x02007F08
#define TB_SCRATCH 0x02007300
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
  /* The next register read is sent at once; the late answer (80 cycles after the first
   * request) comes while it waits for its own (40 cycles) and is dropped. */
  li    s0, TB_SLOW
  lw    a1, 0(s0)
  CHECK(a1, 0x0F080F08)
  CHECK(s1, 1)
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

  /* Later register accesses to other targets proceed: a store and a load of the scratch
   * register, a byte store and a read of the interrupt lines. */
  TEST_NUM(7)
  li    a2, TB_SCRATCH
  li    t0, 0x5A5A1234
  sw    t0, 0(a2)
  lw    a1, 0(a2)
  CHECK(a1, 0x5A5A1234)
  li    t0, 0xC3
  sb    t0, 1(a2)
  lw    a1, 0(a2)
  CHECK(a1, 0x5A5AC334)
  li    s0, IDSCP_TB_IRQ
  lw    a1, 0(s0)
  CHECK(a1, 0)
  CHECK(s1, 4)

  /* Two more dead-target reads (three tags owed in all): the scratch register still works. */
  TEST_NUM(8)
  li    s0, TB_NEVER
  lw    a1, 0(s0)
  CHECK(s1, 5)
  li    t0, 0x11112222
  sw    t0, 0(a2)
  lw    a1, 0(s0)
  CHECK(s1, 6)
  CHECK(a3, 5)
  lw    a1, 0(a2)
  CHECK(a1, 0x11112222)
  CHECK(s1, 6)

  /* A fourth dead-target read owes the last tag: the next register access is held back and
   * times out before it is sent (load access fault, mtval its address). */
  TEST_NUM(9)
  lw    a1, 0(s0)
  CHECK(s1, 7)
  li    a1, 0x77
  lw    a1, 0(a2)
  CHECK(s1, 8)
  CHECK(a3, 5)
  CHECK_REG(a4, a2)
  CHECK(a1, 0x77)
  PASS

#include "trap_skip.inc"
