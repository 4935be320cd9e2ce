/* top_err_ctq, compute part (hart 0): waits until its view of the hand-over holds
 * ERR_CTQ_WORDS words, pops them through HART_POP, acknowledges through HART_ACK, and reports
 * the first word in value and the XOR of all words, each rotated by its index, as result.
 */
#include "top_err_cmp.h"
#include "idscp_regs.h"

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t first = 0;
  uint32_t mix = 0;
  uint32_t avail;
  if (a->magic != TOP_ARGS_MAGIC || h != 0) park();
  err_cmp_trap_install();
  do {
    avail = err_lw(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_AVAIL_OFFSET(0));
  } while ((avail & IDSCP_CTQ_HART_AVAIL_WORDS_MASK) < ERR_CTQ_WORDS);
  for (uint32_t i = 0; i < ERR_CTQ_WORDS; i++) {
    uint32_t w = err_lw(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_POP_OFFSET(0));
    if (i == 0) first = w;
    mix ^= (w << i) | (w >> ((32u - i) & 31u));
  }
  err_sw(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_ACK_OFFSET(0), 1u);
  err_report(a, h, mix, first);
}
