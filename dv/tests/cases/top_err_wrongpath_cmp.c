/* top_err_wrongpath, compute part (hart 0): a loop of 16 iterations whose exit branch falls
 * through 15 times into a load of ERR_DC_LINE word 0 and is taken on the last, when the load's
 * address has become ERR_POISON_WORD: on that iteration the load lies on the mispredicted
 * path only. The hart reports the sum of the loaded words in value, then waits for the go
 * flag (ready marker 1) and loads ERR_POISON_WORD on the correct path.
 */
#include "top_err_cmp.h"

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  volatile struct err_res *r;
  volatile uint32_t *go;
  uint32_t h = hart_index();
  uint32_t sum = 0;
  if (a->magic != TOP_ARGS_MAGIC || h != 0) park();
  err_cmp_trap_install();
  r  = (volatile struct err_res *)(a->mbox + ERR_RES_OFF);
  go = (volatile uint32_t *)(a->mbox + ERR_GO_OFF);
  __asm__ volatile(
      "  li   t3, 16\n"
      "1:\n"
      "  addi t3, t3, -1\n"
      "  seqz t6, t3\n"
      "  neg  t6, t6\n"
      "  and  t6, t6, %2\n"
      "  add  t6, t6, %1\n"
      "  beqz t3, 2f\n"
      "  lw   t0, 0(t6)\n"
      "  add  %0, %0, t0\n"
      "  j    1b\n"
      "2:\n"
      : "+r"(sum)
      : "r"(ERR_DC_LINE), "r"(ERR_POISON_WORD - ERR_DC_LINE)
      : "t0", "t3", "t6", "memory");
  r->value = sum;
  r->traps = err_cmp_trap[h][0];
  r->mcause = ERR_READY(1);
  while (go[0] == 0) {
  }
  (void)err_lw(ERR_POISON_WORD);
  err_report(a, h, 0, sum);
}
