/* top_err_poison, compute part: hart 0 loads ERR_POISON_WORD, whose refill beat the testbench
 * returns with RUSER poison (the load takes an access fault, which the trap recorder skips),
 * then loads it again (a clean refill); every released hart then runs the CRC32 of its buffer
 * and reports it, its trap record and hart 0's second load value. The CRC32 of every hart is
 * compared with QEMU's run of top_err_poison_q<k>_cmp (top_err_cmp.h).
 */
#include "top_err_cmp.h"

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t value = 0;
  uint32_t q = qemu_hart;
  if (q != TOP_QEMU_NONE) err_crc_start(q, TOP_CRC_LEN, 0);  /* QEMU variant: hart q alone */
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  err_cmp_trap_install();
  if (h == 0) {
    (void)err_lw(ERR_POISON_WORD);
    value = err_lw(ERR_POISON_WORD);
  }
  err_crc_start(h, a->len, value);
}
