/* top_err_rf, compute part: each released hart writes the address of its check instruction
 * and a ready marker into its result block, then waits in a loop whose only register write is
 * the load of its go flag into t1 (x6), read eight instructions later by the check branch, out
 * of reach of forwarding, so that an injected parity error in that write stops the hart at
 * the branch. On go 1 it runs the CRC32 of its buffer, reports it, and waits again (marker 2)
 * on its second go flag, which never comes.
 */
#include "top_err_cmp.h"

static void wait_go(volatile uint32_t *go, volatile struct err_res *r, uint32_t marker) {
  __asm__ volatile(
      "  la   t2, 2f\n"
      "  sw   t2, 0(%1)\n"
      "  fence\n"
      "  sw   %2, 0(%3)\n"
      "1:\n"
      "  lw   t1, 0(%0)\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "  nop\n"
      "2:\n"
      "  beqz t1, 1b\n"
      :
      : "r"(go), "r"(&r->value), "r"(marker), "r"(&r->mcause)
      : "t1", "t2", "memory");
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  volatile struct err_res *r;
  volatile uint32_t *go;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  r  = (volatile struct err_res *)(a->mbox + ERR_RES_OFF) + h;
  go = (volatile uint32_t *)(a->mbox + ERR_GO_OFF) + 2u * h;
  mb = (struct top_mbox *)a->mbox + h;
  wait_go(&go[0], r, ERR_READY(1));
  mb->result = err_crc(h, a->len);
  mb->done   = TOP_DONE(h);
  wait_go(&go[1], r, ERR_READY(2));
  park();
}
