/* top_stream_ld, compute part: the stream kernel with register-pair loads. As top_stream
 * (top_stream_cmp.c), each released hart h loads every word of its own 64 KB region
 * [TOP_STREAM_BASE + h * TOP_STREAM_STRIDE, + TOP_STREAM_BYTES) of the memory window between
 * the benchmark markers, then writes the sum of the last two words of every 128-byte block and
 * the done word to its mailbox and waits; the testbench checks the sum from its own memory
 * model. The loop makes 16 Zilsd LD per
 * iteration (128 bytes, four cache lines), written with .insn because the toolchain predates
 * Zilsd (LOAD opcode, funct3 3; rd even, the pair {rd + 1, rd}), so the program is compared
 * with the reference model only. Each iteration is 16 LD, 2 ADD, one ADDI and one branch.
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

/* The load stream over [p, p + words), words a multiple of 32 (and not zero): 16 LD per
 * iteration (128 bytes, four cache lines) into eight register pairs, then the last pair added
 * into the two sums, so that the loop is bound by the loads, not by the additions. The result
 * is the sum of the last two words of every 128-byte block; every loaded pair is checked by the
 * top-level retirement comparison. */
static uint32_t __attribute__((noinline, noipa)) stream_sum_ld(const uint32_t *p,
                                                                uint32_t words) {
  uint32_t        s0  = 0;
  uint32_t        s1  = 0;
  const uint32_t *end = p + words;
  __asm__ volatile(
      "1:\n"
      "  .insn i 0x03, 3, s2, 0(%[p])\n"
      "  .insn i 0x03, 3, s4, 8(%[p])\n"
      "  .insn i 0x03, 3, s6, 16(%[p])\n"
      "  .insn i 0x03, 3, s8, 24(%[p])\n"
      "  .insn i 0x03, 3, s10, 32(%[p])\n"
      "  .insn i 0x03, 3, t3, 40(%[p])\n"
      "  .insn i 0x03, 3, t5, 48(%[p])\n"
      "  .insn i 0x03, 3, a6, 56(%[p])\n"
      "  .insn i 0x03, 3, s2, 64(%[p])\n"
      "  .insn i 0x03, 3, s4, 72(%[p])\n"
      "  .insn i 0x03, 3, s6, 80(%[p])\n"
      "  .insn i 0x03, 3, s8, 88(%[p])\n"
      "  .insn i 0x03, 3, s10, 96(%[p])\n"
      "  .insn i 0x03, 3, t3, 104(%[p])\n"
      "  .insn i 0x03, 3, t5, 112(%[p])\n"
      "  .insn i 0x03, 3, a6, 120(%[p])\n"
      "  addi %[p], %[p], 128\n"
      "  add  %[s0], %[s0], a6\n"
      "  add  %[s1], %[s1], a7\n"
      "  bltu %[p], %[end], 1b\n"
      : [p] "+r"(p), [s0] "+r"(s0), [s1] "+r"(s1)
      : [end] "r"(end)
      : "s2", "s3", "s4", "s5", "s6", "s7", "s8", "s9", "s10", "s11", "t3", "t4", "t5", "t6",
        "a6", "a7", "memory");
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
  bytes &= ~127u;
  sum = 0;
  top_wr32(TOP_MARK(h), TOP_MARK_STREAM_BEGIN);
  __asm__ volatile("" ::: "memory");
  if (bytes != 0) {
    sum = stream_sum_ld((const uint32_t *)(TOP_STREAM_BASE + h * TOP_STREAM_STRIDE), bytes >> 2);
  }
  __asm__ volatile("" : "+r"(sum) : : "memory");
  top_wr32(TOP_MARK(h), TOP_MARK_STREAM_END);
  mb->result = sum;
  mb->done   = TOP_DONE(h);
  park();
}
