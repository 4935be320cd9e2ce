/* Control core: triggers. The testbench's trigger registers (IDSCP_TB_TRIG, core testbench only)
 * stand in for the debug module's: trigger t at +8 t (address) and +8 t + 4 (control: exec 0,
 * load 1, store 2, action 4). Breakpoint-exception action: an execute trigger (the instruction
 * does not execute, mcause 3, mtval its pc), a load trigger on one byte of a word (hit by a
 * word load and a half-word load covering the byte, mtval the access address; missed by a byte
 * load of another byte), a store trigger (the store is not performed). Enter-debug action: an
 * execute trigger and a load trigger; the testbench's debug host checks dpc, dcsr and
 * mscratch, writes 0x5A5A5A5A into a0 and 0x600D0000 + n into mscratch at its n-th halt by
 * abstract access, and resumes; the instruction then executes once.
 * The handler (trap_skip.inc) skips the trapping instruction. Expected values from the
 * specification. */
#include "idscp_test.h"
#define IDSCP_TB_TRIG 0x02007100
#define TRIG_SET(t, addr_reg, ctrl) \
  sw addr_reg, (8 * (t))(s0);       \
  li t0, ctrl;                      \
  sw t0, (8 * (t) + 4)(s0)
#define TRIG_OFF(t) sw zero, (8 * (t) + 4)(s0)
  .text
  .globl main
main:
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    s0, IDSCP_TB_TRIG
  SCRATCH(a2)
  li    t0, 0x11223344
  sw    t0, 0(a2)

  /* Execute trigger, breakpoint exception. */
  TEST_NUM(1)
  la    a1, 1f
  TRIG_SET(0, a1, 0x11)
  li    a0, 5
1:
  addi  a0, a0, 1
  CHECK(a0, 5)
  CHECK(s1, 1)
  CHECK(a3, 3)
  CHECK_REG(a4, a1)
  TRIG_OFF(0)

  /* Load trigger on the byte at scratch + 1, breakpoint exception. */
  TEST_NUM(2)
  addi  a1, a2, 1
  TRIG_SET(1, a1, 0x12)
  li    a0, 0
  lw    a0, 0(a2)
  CHECK(a0, 0)
  CHECK(s1, 2)
  CHECK(a3, 3)
  CHECK_REG(a4, a2)
  lbu   a0, 2(a2)
  CHECK(a0, 0x22)
  CHECK(s1, 2)
  lh    a0, 0(a2)
  CHECK(a0, 0x22)
  CHECK(s1, 3)
  CHECK_REG(a4, a2)
  TRIG_OFF(1)

  /* Store trigger on the byte at scratch + 2, breakpoint exception. */
  TEST_NUM(3)
  addi  a1, a2, 2
  TRIG_SET(2, a1, 0x14)
  li    t0, 0x55667788
  sw    t0, 0(a2)
  CHECK(s1, 4)
  CHECK(a3, 3)
  lw    a0, 0(a2)
  CHECK(a0, 0x11223344)
  TRIG_OFF(2)

  /* Execute trigger, enter debug mode: the host writes a0 before the instruction runs. */
  TEST_NUM(4)
  li    t0, 0x0BADF00D
  csrw  mscratch, t0
  la    a1, 2f
  TRIG_SET(3, a1, 0x01)
  li    a0, 0
2:
  addi  a0, a0, 1
  CHECK(a0, 0x5A5A5A5B)
  csrr  a1, mscratch
  CHECK(a1, 0x600D0001)

  /* Load trigger, enter debug mode: the load runs after the resume. */
  TEST_NUM(5)
  TRIG_SET(3, a2, 0x02)
  li    a0, 0
  lw    a1, 0(a2)
  CHECK(a1, 0x11223344)
  CHECK(a0, 0x5A5A5A5A)
  csrr  a1, mscratch
  CHECK(a1, 0x600D0002)
  TRIG_OFF(3)
  CHECK(s1, 4)
  PASS

#include "trap_skip.inc"
