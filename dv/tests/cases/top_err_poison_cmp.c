/* top_err_poison, compute part: hart 0 loads ERR_POISON_WORD, whose refill beat the testbench
 * returns with RUSER poison (the load takes an access fault, which the trap recorder skips),
 * then loads it again (a clean refill); every released hart then runs the CRC32 of its buffer
 * and reports it, its trap record and hart 0's second load value.
 */
#include "top_err_cmp.h"

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t value = 0;
  uint32_t crc;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  err_cmp_trap_install();
  if (h == 0) {
    (void)err_lw(ERR_POISON_WORD);
    value = err_lw(ERR_POISON_WORD);
  }
  crc = err_crc(h, a->len);
  err_report(a, h, crc, value);
}
