/* top_irq, compute part: every released hart enables its external, timer and software
 * interrupts (handler: irq_service of top_irq_lib.h in context 1 + hart, logging into its
 * struct irq_log), reports ready, runs the table-driven CRC32 on its own buffer while the
 * control core sends it interrupts, writes the result and the done word to its mailbox, and
 * then waits in WFI, still serving interrupts. Hart 0 stores its handler's address for the
 * testbench's latency figure.
 */
#include "top_common.h"
#include "top_expected.h"
#include "top_irq_lib.h"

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
  uint32_t         table[256];
  uint8_t          buf[TOP_CRC_LEN];
  uint32_t         h = hart_index();
  uint32_t         crc;
  uint32_t         diff = 0;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb   = (struct top_mbox *)a->mbox + h;
  logs = (struct irq_log *)(a->mbox + TOP_IRQ_LOG_OFF);
  if (h == 0) top_wr32(TOP_IRQ_BENCH_CMP, (uint32_t)&irq_handler);
  irq_enable(irq_handler);
  logs[h].ready = 1;
  top_crc32_table(table);
  top_fill(buf, TOP_CRC_LEN, h);
  crc = top_crc32(table, buf, TOP_CRC_LEN);
  for (int p = 1; p < TOP_CRC_PASSES; p++) {
    __asm__ volatile("" : : : "memory");
    diff |= top_crc32(table, buf, TOP_CRC_LEN) ^ crc;
  }
  if (diff != 0) crc = ~crc;
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
