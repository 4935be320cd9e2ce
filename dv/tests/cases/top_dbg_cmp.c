/* top_dbg, compute part: hart 0 runs the known code of top_dbg_lib.h for the testbench's
 * debugger (halt, abstract access, steps, triggers) and reports DBG_OK or an error number in
 * its mailbox; every other hart h runs its own kernel (top_cmp_kernels.h) DBG_KERNEL_RUNS
 * times, which the debugger halts, steps and resumes at random, and reports the result.
 */
#include "top_common.h"
#include "top_expected.h"
#include "top_dbg_lib.h"
#include "top_cmp_kernels.h"

#define DBG_KERNEL_RUNS 8

static volatile struct dbg_traps traps;
static volatile uint32_t         ld_var;
static volatile uint32_t         st_var;

static void __attribute__((interrupt("machine"), aligned(4))) trap_handler(void) {
  dbg_trap_record(&traps);
}

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t         h = hart_index();
  uint32_t         crc;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox + h;
  if (h == 0) {
    __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
    crc = dbg_run(&traps, 1, &ld_var, &st_var);
  } else {
    crc = top_kernel_run(h, DBG_KERNEL_RUNS);
  }
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
