/* top_one_irq, compute part: every released hart enables only its software interrupt
 * (handler: clear the hart's own MSIP in the interrupt controller, wait until mip shows it
 * low, count it), then runs its own kernel (top_cmp_kernels.h), counting units in its log,
 * writes the result and the done word to its mailbox and waits in WFI.
 */
#include "idscp_regs.h"
#include "top_mh.h"
#include "top_cmp_kernels.h"

static struct mh_log *volatile logs;

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((interrupt("machine"), aligned(4))) msi_handler(void) {
  uint32_t h = hart_index();
  uint32_t cause;
  uint32_t mip;
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  if (cause == 0x80000003u) {
    top_wr32(IDSCP_INTC_BASE + IDSCP_INTC_MSIP_OFFSET(1u + h), 0);
    do {
      __asm__ volatile("csrr %0, mip" : "=r"(mip));
    } while (mip & (1u << 3));
    logs[h].msi++;
  } else {
    logs[h].other = cause;
  }
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_kernel k;
  struct top_mbox  *mb;
  uint32_t          h = hart_index();
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb   = (struct top_mbox *)a->mbox + h;
  logs = mh_log_of(a->mbox, 0);
  __asm__ volatile("csrw mtvec, %0" : : "r"(msi_handler));
  __asm__ volatile("csrw mie, %0" : : "r"(1u << 3));
  __asm__ volatile("csrsi mstatus, 8");
  top_kernel_init(&k, h);
  logs[h].ready = 1;
  while (!top_kernel_step(&k)) logs[h].progress = k.i;
  mb->result = top_kernel_result(&k);
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
