/* top_rst_pc, compute part: two start addresses, so that the pc a hart starts at after a
 * release is visible in memory. Released through HART_CTRL.RST at HART_BOOT_PC (the image's
 * entry), a hart runs main: it counts its start in its mailbox (pad[0]), publishes the address
 * of rst_pc_entry (pad[1]), stores RST_PC_BOOT_WORD to its mailbox's result word and spins.
 * rst_pc_entry, the restart pc the control core programs, needs no register, stack or data
 * from a previous start: it stores RST_PC_RESTART_WORD to the same word and spins.
 */
#include "top_rst_pc.h"

/* The restart entry: its own 64-byte block, so that no fetch of main's code covers it. */
__asm__(
    "  .section .text.rst_pc_entry, \"ax\"\n"
    "  .balign 64\n"
    "  .globl rst_pc_entry\n"
    "rst_pc_entry:\n"
    "  li    t0, 0x80040000\n" /* TOP_ARGS */
    "  lw    t0, 0(t0)\n"   /* struct top_args.mbox */
    "  csrr  t1, mhartid\n" /* compute hart h has mhartid h + 1 */
    "  addi  t1, t1, -1\n"
    "  slli  t1, t1, 4\n"   /* sizeof(struct top_mbox) */
    "  add   t0, t0, t1\n"
    "  li    t1, " RST_PC_STR(RST_PC_RESTART_WORD) "\n"
    "  sw    t1, 4(t0)\n"   /* struct top_mbox.result */
    "1:\n"
    "  j     1b\n");

void rst_pc_entry(void);
_Static_assert(TOP_ARGS == 0x80040000u, "rst_pc_entry reads the argument block at TOP_ARGS");

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb;
  uint32_t h = hart_index();
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox + h;
  mb->pad[0] = mb->pad[0] + 1u;
  mb->pad[1] = (uint32_t)(uintptr_t)rst_pc_entry;
  mb->result = RST_PC_BOOT_WORD;
  for (;;) {
  }
}
