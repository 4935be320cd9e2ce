/* top_fencei, compute part (top_fencei.h): hart 0 rewrites and calls the code buffer with
 * FENCE.I, then lets the control core rewrite it and invalidate the instruction cache. Every
 * other hart waits in WFI. The rounds run back to back from one function whose code and the
 * buffer fall into different sets of the instruction cache in both configurations (the
 * function starts on a 1 KB boundary and is shorter than 512 bytes; the buffer sits 512 bytes
 * into a 1 KB-aligned block), so the buffer's line stays in the cache from one round to the
 * next and only an invalidation removes the old code.
 */
#include "top_fencei.h"

static volatile uint32_t code_area[256] __attribute__((aligned(1024)));
#define CODE_BUF (&code_area[128])

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((noinline, aligned(1024))) run_rounds(uint32_t mbox) {
  volatile uint32_t *buf = CODE_BUF;
  uint32_t (*fn)(void) = (uint32_t (*)(void))(uintptr_t)buf;
  for (uint32_t r = 0; r < FI_ROUNDS; r++) {
    if (r < FI_FENCEI_ROUNDS) {
      buf[0] = FI_ADDI_A0(FI_VALUE(r));
      buf[1] = FI_RET;
      __asm__ volatile("fence.i" ::: "memory");
    } else {
      *(volatile uint32_t *)FI_REQ(mbox) = r + 1u;
      while (*(volatile uint32_t *)FI_ACK(mbox) != r + 1u) {
      }
    }
    *(volatile uint32_t *)FI_GOT(mbox, r) = fn();
  }
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || hart_index() != 0) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox;
  *(volatile uint32_t *)FI_BUF(a->mbox) = (uint32_t)(uintptr_t)CODE_BUF;
  run_rounds(a->mbox);
  mb->result = FI_ROUNDS;
  mb->done = TOP_DONE(0);
  for (;;) __asm__ volatile("wfi");
}
