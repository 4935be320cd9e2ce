/* top_dtcm64, compute part: hart 0 reads the shared DTCM block DT_LOOPS times with a Zilsd LD
 * while the control core rewrites it, and classifies each pair: (k, ~k) or (k, ~(k - 1)) are
 * states of memory, anything else is a torn read. Between the reads it writes its own block
 * with one SD and reads it back with LD. LD and SD are written with .insn (the toolchain
 * predates Zilsd): LD {a1, a0}, SD {a3, a2}. Other harts wait in WFI.
 */
#include "top_dtcm64.h"

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static inline void ld_pair(uint32_t addr, uint32_t *lo, uint32_t *hi) {
  register uint32_t r0 __asm__("a0");
  register uint32_t r1 __asm__("a1");
  __asm__ volatile(".insn i 0x03, 3, a0, 0(%2)" : "=r"(r0), "=r"(r1) : "r"(addr) : "memory");
  *lo = r0;
  *hi = r1;
}

static inline void sd_pair(uint32_t addr, uint32_t lo, uint32_t hi) {
  register uint32_t r0 __asm__("a2") = lo;
  register uint32_t r1 __asm__("a3") = hi;
  __asm__ volatile(".insn s 0x23, 3, a2, 0(%0)" : : "r"(addr), "r"(r0), "r"(r1) : "memory");
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb;
  uint32_t         h = hart_index();
  uint32_t         shared;
  uint32_t         own;
  uint32_t         torn = 0;
  uint32_t         between = 0;
  uint32_t         sd_bad = 0;
  if (a->magic != TOP_ARGS_MAGIC || h != 0) {
    for (;;) __asm__ volatile("wfi");
  }
  mb     = (struct top_mbox *)a->mbox;
  shared = a->mbox + DT_SHARED_OFF;
  own    = a->mbox + DT_OWN_OFF;
  for (uint32_t i = 0; i < DT_LOOPS; i++) {
    uint32_t lo;
    uint32_t hi;
    ld_pair(shared, &lo, &hi);
    if (hi == ~(lo - 1u)) {
      between++;
    } else if (hi != ~lo) {
      torn++;
    }
    sd_pair(own, i, ~i ^ DT_OWN_XOR);
    ld_pair(own, &lo, &hi);
    if (lo != i || hi != (~i ^ DT_OWN_XOR)) sd_bad++;
  }
  mb->result = torn;
  mb->pad[0] = between;
  mb->pad[1] = sd_bad;
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
