/* top_dbg, compute part: hart 0 runs the known code of top_dbg_lib.h for the testbench's
 * debugger (halt, abstract access, steps, triggers) and reports DBG_OK or an error number in
 * its mailbox; every other hart h runs its own kernel (top_cmp_kernels.h) DBG_KERNEL_RUNS
 * times, which the debugger halts, steps and resumes at random (no abstract write), and
 * reports the result.
 *
 * QEMU variants (top_dbg_q<k>_cmp.c define TOP_QEMU_HART k before including this file): the
 * image is the same, code and data at the same addresses, except the initial value of
 * qemu_hart, which main reads at run time: then hart k's kernel runs alone and kernel_done
 * ends the program through tohost (0 when the result is TOP_KERNEL_EXPECTED_<k>). The kernel
 * starts on a stack place fixed per hart (__stack_top - 4 KB * hart - DBG_KERNEL_SP_OFF), so
 * that every stack access has the same address in both runs. dv/scripts/qemu_compare.py
 * compares every hart but those of qemu_skip_mask (hart 0, which runs the debugger's
 * sequence) from its first record at kernel_main to its first record at kernel_done with
 * QEMU's.
 */
#include "top_common.h"
#include "top_expected.h"
#include "top_dbg_lib.h"
#include "top_cmp_kernels.h"

#define DBG_KERNEL_RUNS   8
#define DBG_KERNEL_SP_OFF 256u
#define TOP_QEMU_NONE     0xFFFFFFFFu
#ifndef TOP_QEMU_HART
#define TOP_QEMU_HART TOP_QEMU_NONE
#endif

/* The harts that qemu_compare.py leaves out: hart 0 runs the debugger's sequence. */
__asm__("  .globl qemu_skip_mask\n  .set qemu_skip_mask, 0x1\n");

extern char __stack_top[];
extern void test_exit(uint32_t code) __attribute__((noreturn));

/* Read at run time, so that the DUT image and the variants differ in this word only. */
static volatile const uint32_t qemu_hart = TOP_QEMU_HART;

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

static void __attribute__((noreturn)) park(void) {
  for (;;) __asm__ volatile("wfi");
}

static void report(uint32_t h, uint32_t result) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb = (struct top_mbox *)a->mbox + h;
  mb->result = result;
  mb->done   = TOP_DONE(h);
}

static void __attribute__((noinline, noipa, noreturn, used)) kernel_done(uint32_t h,
                                                                         uint32_t result) {
  static const uint32_t expected[4] = {
    TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
  };
  if (qemu_hart != TOP_QEMU_NONE) test_exit(result == expected[h & 3u] ? 0u : 1u);
  report(h, result);
  park();
}

static void __attribute__((noinline, noipa, noreturn, used)) kernel_main(uint32_t h) {
  kernel_done(h, top_kernel_run(h, DBG_KERNEL_RUNS));
}

/* Starts kernel_main(h) on the hart's fixed stack place; does not return. */
static inline void __attribute__((noreturn)) kernel_start(uint32_t h) {
  register uint32_t a0 __asm__("a0") = h;
  uint32_t          sp = (uint32_t)(uintptr_t)__stack_top - (h << 12) - DBG_KERNEL_SP_OFF;
  __asm__ volatile("mv sp, %1\n\tj kernel_main" : : "r"(a0), "r"(sp) : "memory");
  __builtin_unreachable();
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t q = qemu_hart;
  if (q != TOP_QEMU_NONE) kernel_start(q);
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  if (h != 0) kernel_start(h);
  __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
  report(h, dbg_run(&traps, 1, &ld_var, &st_var));
  park();
}
