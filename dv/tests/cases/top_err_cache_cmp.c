/* top_err_cache, compute part (hart 0 only): first of all, before any other cached load, the
 * hart reads the eight words of the line ERR_DC_LINE under the trap recorder (so the line's
 * refill is the first write into the data cache after the control core armed an injection),
 * then reads any faulting word again; it reports in value a bit per word that read wrong
 * (after the reload) and, in the trap record, the fault of the first pass. Then it runs the
 * CRC32 of its buffer, whose code comes through the instruction cache, which is compared with
 * QEMU's run of top_err_cache_q0_cmp (top_err_cmp.h); the other harts only wait.
 */
#include "top_err_cmp.h"

/* The harts that qemu_compare.py leaves out: harts 1 and up only wait. */
__asm__("  .globl qemu_skip_mask\n  .set qemu_skip_mask, 0xe\n");

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t bad = 0;
  uint32_t v[8];
  uint32_t q;
  if (h != 0) park();
  err_cmp_trap_install();
  /* The first cached loads: a faulting load leaves its register unwritten, so a word that
   * reads wrong is read again (its line was invalidated and is refetched). */
  for (uint32_t i = 0; i < 8; i++) v[i] = err_lw(ERR_DC_LINE + 4u * i);
  for (uint32_t i = 0; i < 8; i++) {
    if (v[i] != ERR_DC_WORD(i)) v[i] = err_lw(ERR_DC_LINE + 4u * i);
    if (v[i] != ERR_DC_WORD(i)) bad |= 1u << i;
  }
  /* qemu_hart is read only now: its line may not be the first refill after the injection. */
  q = qemu_hart;
  if (q != TOP_QEMU_NONE) err_crc_start(q, TOP_CRC_LEN, 0);  /* QEMU variant: hart q alone */
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  err_crc_start(h, a->len, bad);
}
