/* top_irq, compute part: every released hart enables its external, timer and software
 * interrupts (handler: irq_service of top_irq_lib.h in context 1 + hart, logging into its
 * struct irq_log), reports ready, runs its own kernel (top_cmp_kernels.h) IRQ_KERNEL_RUNS
 * times while the control core sends it interrupts, writes the result and the done word to
 * its mailbox, and then waits in WFI, still serving interrupts. Hart 0 stores its handler's
 * address for the testbench's latency figure.
 */
#include "top_common.h"
#include "top_expected.h"
#include "top_irq_lib.h"
#include "top_cmp_kernels.h"

#define IRQ_KERNEL_RUNS 8

static struct irq_log *volatile logs;

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((interrupt("machine"), aligned(4))) irq_handler(void) {
  uint32_t h = hart_index();
  irq_service(1u + h, logs + h);
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t         h = hart_index();
  uint32_t         crc;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb   = (struct top_mbox *)a->mbox + h;
  logs = (struct irq_log *)(a->mbox + TOP_IRQ_LOG_OFF);
  if (h == 0) top_wr32(TOP_IRQ_BENCH_CMP, (uint32_t)&irq_handler);
  irq_enable(irq_handler);
  logs[h].ready = 1;
  crc = top_kernel_run(h, IRQ_KERNEL_RUNS);
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
