/* Control core: voter disagreement events and the voter self-test injection. A write to the
 * testbench injection register (IDSCP_TB_INJ, core testbench only; bits 6:5 register, 4:0 bit,
 * 15 a second bit in bits 14:8) holds the core's inj_i armed until the core reports the
 * injection done. Each injection inverts copy A of one bit of mscratch, mepc, mcause or mtval
 * for one cycle: the voted value is unchanged and mtmrerr counts one event (two bits at once
 * are one event). mtmrerr is cleared by a write; with mtmrthr = 2 the second event raises
 * the firmware-first interrupt (cause 16), whose handler clears mtmrerr. Expected values from
 * the specification. */
#define HAVE_IRQ_CLEAR
#include "idscp_test.h"
#define IDSCP_TB_INJ 0x02007200
#define CSR_MTMRERR 0x7c0
#define CSR_MTMRTHR 0x7c1
#define DELAY nop; nop; nop; nop; nop; nop; nop; nop
#define INJ(reg, bit)             \
  li t0, ((reg) << 5) | (bit);    \
  sw t0, 0(s0);                   \
  DELAY
#define INJ2(reg_a, bit_a, reg_b, bit_b)                                       \
  li t0, 0x8000 | ((((reg_b) << 5) | (bit_b)) << 8) | ((reg_a) << 5) | (bit_a); \
  sw t0, 0(s0);                                                                \
  DELAY
  .text
  .globl main
main:
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    s0, IDSCP_TB_INJ

  /* Reset values; one injection into mscratch. */
  TEST_NUM(1)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 0)
  csrr  a0, CSR_MTMRTHR
  CHECK(a0, 0)
  li    t0, 0x12345678
  csrw  mscratch, t0
  INJ(0, 3)
  csrr  a0, mscratch
  CHECK(a0, 0x12345678)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 1)

  /* mepc, mcause, mtval: one event each. */
  TEST_NUM(2)
  INJ(1, 7)
  INJ(2, 31)
  INJ(3, 0)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 4)

  /* Two bits of mscratch in one injection: one event, the value unchanged. */
  TEST_NUM(3)
  INJ2(0, 1, 0, 30)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 5)
  csrr  a0, mscratch
  CHECK(a0, 0x12345678)

  /* Clear by a write. */
  TEST_NUM(4)
  csrw  CSR_MTMRERR, zero
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 0)

  /* Threshold 2: the second event interrupts; the handler clears the count. */
  TEST_NUM(5)
  li    t0, 2
  csrw  CSR_MTMRTHR, t0
  csrr  a0, CSR_MTMRTHR
  CHECK(a0, 2)
  li    t0, 0x10000
  csrw  mie, t0
  csrsi mstatus, 8
  INJ(0, 5)
  CHECK(s1, 0)
  INJ(0, 6)
  li    a1, 1000
1:
  addi  a1, a1, -1
  beqz  a1, 2f
  beqz  s1, 1b
2:
  CHECK(s1, 1)
  CHECK(a3, 0x80000010)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 0)
  INJ(0, 7)
  CHECK(s1, 1)
  csrr  a0, CSR_MTMRERR
  CHECK(a0, 1)
  csrci mstatus, 8
  csrw  CSR_MTMRTHR, zero
  PASS

/* The firmware-first interrupt of the threshold: clear the count (keeps t1). */
irq_clear:
  csrw  CSR_MTMRERR, zero
  ret

#include "trap_skip.inc"
