/* top_stream, compute part: each released hart h sums the 32-bit words of its own 64 KB
 * region [TOP_STREAM_BASE + h * TOP_STREAM_STRIDE, + TOP_STREAM_BYTES) of the memory window,
 * four times the largest data cache, so that every line is a refill from AXI4. The loop sits
 * between the benchmark markers; the hart writes the sum and then the done word to its
 * mailbox and waits. The region is never written: the testbench's memory returns its
 * background pattern there, and the testbench checks the sum from its own memory model.
 */
#include <stdint.h>
#include "top_common.h"

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((noreturn)) park(void) {
  for (;;) __asm__ volatile("wfi");
}

/* Eight loads per iteration: one 32-byte cache line. */
static uint32_t __attribute__((noinline, noipa)) stream_sum(const uint32_t *p, uint32_t words) {
  uint32_t s0 = 0;
  uint32_t s1 = 0;
  for (const uint32_t *end = p + words; p < end; p += 8) {
    s0 += p[0] + p[1] + p[2] + p[3];
    s1 += p[4] + p[5] + p[6] + p[7];
  }
  return s0 + s1;
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t         h = hart_index();
  uint32_t         sum;
  uint32_t         bytes;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  mb    = (struct top_mbox *)a->mbox + h;
  bytes = a->len;
  if (bytes > TOP_STREAM_BYTES) bytes = TOP_STREAM_BYTES;
  top_wr32(TOP_MARK(h), TOP_MARK_STREAM_BEGIN);
  __asm__ volatile("" ::: "memory");
  sum = stream_sum((const uint32_t *)(TOP_STREAM_BASE + h * TOP_STREAM_STRIDE), bytes >> 2);
  __asm__ volatile("" : "+r"(sum) : : "memory");
  top_wr32(TOP_MARK(h), TOP_MARK_STREAM_END);
  mb->result = sum;
  mb->done   = TOP_DONE(h);
  park();
}
