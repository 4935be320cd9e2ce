/* Control core: interrupts and WFI, driven through the testbench interrupt register
 * (IDSCP_TB_IRQ: lines in bits 3:0, delay in cycles in bits 15:8; core testbenches only).
 * Software, timer, external and firmware-first (cause 16) interrupts; direct and vectored
 * mtvec; WFI waking with MIE = 0 without a trap; masking by mie; user mode taking an
 * interrupt with MIE = 0. The handler (trap_skip.inc) clears the lines (irq_clear). */
#define HAVE_IRQ_CLEAR
#include "idscp_test.h"
#define U_ENTER(label)   \
  la t0, label;          \
  csrw mepc, t0;         \
  li t0, 0x1800;         \
  csrc mstatus, t0;      \
  mret;                  \
label:
#define RAISE(lines, delay) \
  li t0, ((delay) << 8) | (lines); \
  sw t0, 0(s0)
#define WAIT_TRAP(n)   \
1:                     \
  li t0, n;            \
  blt s1, t0, 1b
  .text
  .globl main
main:
  SCRATCH(a0)
  sw    ra, 252(a0)
  la    t0, trap_skip
  csrw  mtvec, t0
  li    s1, 0
  li    s0, IDSCP_TB_IRQ
#ifdef IDSCP_CMP
  slli  t0, tp, 2
  add   s0, s0, t0
#define IRQ_LOCAL_BIT  0x20000
#define IRQ_LOCAL_CAUSE 0x80000011
#else
#define IRQ_LOCAL_BIT  0x10000
#define IRQ_LOCAL_CAUSE 0x80000010
#endif
  TEST_NUM(1)
  /* Software interrupt, direct mode. */
  li    t0, 0x8
  csrw  mie, t0
  csrsi mstatus, 8
  RAISE(IDSCP_TB_IRQ_MSIP, 20)
  WAIT_TRAP(1)
  CHECK(a3, 0x80000003)
  TEST_NUM(2)
  /* Timer interrupt, vectored mode, after WFI: interrupts are off until WFI has woken, so
   * the line may rise before or after the WFI is reached. */
  la    t0, vec_table
  ori   t0, t0, 1
  csrw  mtvec, t0
  li    t0, 0x80
  csrw  mie, t0
  csrci mstatus, 8
  RAISE(IDSCP_TB_IRQ_MTIP, 10)
  wfi
  csrsi mstatus, 8
  WAIT_TRAP(2)
  CHECK(a3, 0x80000007)
  TEST_NUM(3)
  /* External interrupt with MIE = 0: WFI wakes, no trap is taken. */
  csrci mstatus, 8
  li    t0, 0x800
  csrw  mie, t0
  RAISE(IDSCP_TB_IRQ_MEIP, 5)
  wfi
  csrr  a1, mip
  li    t0, 0x800
  and   a1, a1, t0
  CHECK(a1, 0x800)
  CHECK(s1, 2)
  jal   irq_clear
  csrsi mstatus, 8
  nop
  nop
  CHECK(s1, 2)
  TEST_NUM(4)
  /* Local interrupt (control core: firmware-first error, cause 16; compute hart: hand-over,
   * cause 17), external masked. */
  li    t0, IRQ_LOCAL_BIT
  csrw  mie, t0
  RAISE(IDSCP_TB_IRQ_FERR | IDSCP_TB_IRQ_MEIP, 3)
  WAIT_TRAP(3)
  CHECK(a3, IRQ_LOCAL_CAUSE)
  TEST_NUM(5)
  /* A pending interrupt that mie masks is not taken. */
  csrw  mie, zero
  RAISE(IDSCP_TB_IRQ_MSIP, 0)
  li    a1, 50
2:
  addi  a1, a1, -1
  bnez  a1, 2b
  CHECK(s1, 3)
  jal   irq_clear
  TEST_NUM(6)
  /* User mode takes an enabled interrupt even with MIE = 0. */
  PMP_ALLOW_ALL
  la    t0, trap_skip
  csrw  mtvec, t0
  csrci mstatus, 8
  li    t0, 0x8
  csrw  mie, t0
  U_ENTER(u1)
  RAISE(IDSCP_TB_IRQ_MSIP, 8)
  WAIT_TRAP(4)
  CHECK(a3, 0x80000003)
  ecall
  CHECK(a3, 8)
  TEST_NUM(7)
  csrw  mie, zero
  SCRATCH(a0)
  lw    ra, 252(a0)
  li    a0, 0
  ret

/* Drops every line and waits for the register write to complete (keeps t1). */
irq_clear:
  sw    zero, 0(s0)
  lw    t0, 0(s0)
  ret

  .option push
  .option norvc
  .align 6
vec_table:
  .rept 32
  j     trap_skip
  .endr
  .option pop
#include "trap_skip.inc"
