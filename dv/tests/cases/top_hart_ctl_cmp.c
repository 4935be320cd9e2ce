/* top_hart_ctl, compute part: every released hart counts its start in its mailbox (pad[0]),
 * runs its own kernel (top_cmp_kernels.h), counting units in its log, writes the result and
 * the done word and waits in WFI. Hart MH_FENCEI_HART also rewrites code between kernel units:
 * MH_FENCEI_ROUNDS times it writes "li a0, <value>; ret" with a new value into a code buffer
 * in the memory window, executes FENCE.I, calls the buffer and counts the rounds that returned
 * the value just written.
 */
#include "top_mh.h"
#include "top_cmp_kernels.h"

/* Code buffer in the memory window (data section: written by stores, fetched after FENCE.I). */
static volatile uint32_t code_buf[2] __attribute__((aligned(8)));

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

/* Writes "addi a0, zero, value; jalr zero, 0(ra)" (value below 2048), FENCE.I, calls it. */
static uint32_t __attribute__((noinline)) rewrite_and_run(uint32_t value) {
  uint32_t (*fn)(void) = (uint32_t (*)(void))(uintptr_t)code_buf;
  code_buf[0] = (value << 20) | 0x00000513u;
  code_buf[1] = 0x00008067u;
  __asm__ volatile("fence.i" ::: "memory");
  return fn();
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_kernel k;
  struct top_mbox  *mb;
  struct mh_log    *lg;
  uint32_t          h = hart_index();
  uint32_t          round = 0;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox + h;
  lg = mh_log_of(a->mbox, h);
  mb->done = 0;
  mb->pad[0] = mb->pad[0] + 1u;
  lg->fencei = 0;
  lg->progress = 0;
  top_kernel_init(&k, h);
  lg->ready = 1;
  while (!top_kernel_step(&k)) {
    lg->progress = k.i;
    if (h == MH_FENCEI_HART && round < MH_FENCEI_ROUNDS && (k.i & 31u) == 0) {
      uint32_t v = 0x100u + 0x155u * round + h;
      if (rewrite_and_run(v) == v) lg->fencei = lg->fencei + 1u;
      round++;
    }
  }
  mb->result = top_kernel_result(&k);
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
