/* top_axprot, control core alone: AxPROT of the control core's AXI4 accesses (the
 * integration guide, "AXI4 manager"; the control-core page, mstatus.MPRV). The control core
 * stores a word to a device-window address and to a memory-window address and loads it back,
 * in three privileges, each at its own pair of addresses (AXPROT_DEV + off, AXPROT_MEM + off):
 * - off 0x00, machine mode;
 * - off 0x10, machine mode with mstatus.MPRV = 1 and MPP = U (loads and stores take user
 *   privilege);
 * - off 0x20, user mode (entered by MRET, left by ECALL).
 * PMP entries 0 and 1 give user mode R and W over 64 bytes at each address, entry 2 R and X
 * over the ITCM (the code that runs in user mode); user mode touches no stack. Each load must
 * return its store's value and user mode must leave by its ECALL (mcause 8). The testbench
 * checks AxPROT of every AR and AW (tb_top_axprot.svh).
 */
#include "top_ctrl_lib.h"

#define AXPROT_DEV 0x40060000u
#define AXPROT_MEM 0x80060000u

#define AXPROT_ERR_M    70  /* a machine-mode load did not return its store */
#define AXPROT_ERR_MPRV 71  /* an MPRV load did not return its store, or MPRV faulted */
#define AXPROT_ERR_U    72  /* a user-mode load did not return its store, or no ECALL */
#define AXPROT_ERR_PMP  73  /* pmpcfg0 does not read back */

#define MSTATUS_MPP  0x1800u
#define MSTATUS_MPRV 0x20000u

/* axprot_mprv(dev, mem, value): with MPRV = 1 and MPP = U, stores value to both words and
 * loads them back (no stack access in between); returns the loads' XOR with value, OR-ed.
 * axprot_user(dev, mem, value): the same in user mode, entered by MRET and left by ECALL
 * through a trap vector of its own; returns mcause in bits 7:0 and the loads' mismatch in
 * bit 8. Both restore mstatus.MPP = M and MPRV = 0, and axprot_user restores mtvec. */
__asm__(
    "  .text\n"
    "  .globl axprot_mprv\n"
    "  .balign 4\n"
    "axprot_mprv:\n"
    "  li    t0, 0x1800\n"
    "  csrc  mstatus, t0\n"
    "  li    t1, 0x20000\n"
    "  csrs  mstatus, t1\n"
    "  sw    a2, 0(a0)\n"
    "  lw    a3, 0(a0)\n"
    "  sw    a2, 0(a1)\n"
    "  lw    a4, 0(a1)\n"
    "  csrc  mstatus, t1\n"
    "  csrs  mstatus, t0\n"
    "  xor   a3, a3, a2\n"
    "  xor   a4, a4, a2\n"
    "  or    a0, a3, a4\n"
    "  ret\n"
    "  .globl axprot_user\n"
    "  .balign 4\n"
    "axprot_user:\n"
    "  csrr  a5, mtvec\n"
    "  la    t0, 2f\n"
    "  csrw  mtvec, t0\n"
    "  la    t0, 1f\n"
    "  csrw  mepc, t0\n"
    "  li    t0, 0x1800\n"
    "  csrc  mstatus, t0\n"
    "  mret\n"
    "1:\n"
    "  sw    a2, 0(a0)\n"
    "  lw    a3, 0(a0)\n"
    "  sw    a2, 0(a1)\n"
    "  lw    a4, 0(a1)\n"
    "  ecall\n"
    "  .balign 4\n"
    "2:\n"
    "  csrw  mtvec, a5\n"
    "  li    t0, 0x1800\n"
    "  csrs  mstatus, t0\n"
    "  xor   a3, a3, a2\n"
    "  xor   a4, a4, a2\n"
    "  or    a3, a3, a4\n"
    "  snez  a3, a3\n"
    "  slli  a3, a3, 8\n"
    "  csrr  a0, mcause\n"
    "  andi  a0, a0, 0xff\n"
    "  or    a0, a0, a3\n"
    "  ret\n");

uint32_t axprot_mprv(uint32_t dev, uint32_t mem, uint32_t value);
uint32_t axprot_user(uint32_t dev, uint32_t mem, uint32_t value);

/* NAPOT pmpaddr of a naturally aligned region of <bytes> (a power of two, at least 8). */
static uint32_t napot(uint32_t base, uint32_t bytes) {
  return (base >> 2) | ((bytes >> 3) - 1u);
}

int main(void) {
  struct top_sys s;
  volatile uint32_t *dev = (volatile uint32_t *)AXPROT_DEV;
  volatile uint32_t *mem = (volatile uint32_t *)AXPROT_MEM;
  uint32_t cfg;
  uint32_t r;
  int rc;
  con_puts("top_axprot: control core running\n");
  rc = top_probe(&s);
  if (rc == 0) rc = top_set_windows();
  if (rc != 0) return rc;
  /* Machine mode. */
  dev[0] = 0x11110000u;
  mem[0] = 0x22220000u;
  if (dev[0] != 0x11110000u || mem[0] != 0x22220000u) return AXPROT_ERR_M;
  con_puts("machine mode done\n");
  /* PMP: user R/W on both 64-byte regions, user R/X on the ITCM (entries 0 to 2, NAPOT). */
  __asm__ volatile("csrw pmpaddr0, %0" ::"r"(napot(AXPROT_DEV, 64u)));
  __asm__ volatile("csrw pmpaddr1, %0" ::"r"(napot(AXPROT_MEM, 64u)));
  __asm__ volatile("csrw pmpaddr2, %0" ::"r"(napot(0u, s.itcm_bytes)));
  __asm__ volatile("csrw pmpcfg0, %0" ::"r"(0x001D1B1Bu));
  __asm__ volatile("csrr %0, pmpcfg0" : "=r"(cfg));
  if (cfg != 0x001D1B1Bu) return AXPROT_ERR_PMP;
  /* Machine mode with MPRV, MPP = U. */
  r = axprot_mprv(AXPROT_DEV + 0x10u, AXPROT_MEM + 0x10u, 0x33330010u);
  if (r != 0u) return AXPROT_ERR_MPRV;
  con_puts("MPRV done\n");
  /* User mode. */
  r = axprot_user(AXPROT_DEV + 0x20u, AXPROT_MEM + 0x20u, 0x44440020u);
  if (r != 8u) {
    con_hex(r);
    con_putc('\n');
    return AXPROT_ERR_U;
  }
  con_puts("user mode done\n");
  __asm__ volatile("csrw pmpcfg0, zero");
  con_puts("top_axprot: pass\n");
  return 0;
}
