/* Idaho-SCP whole-complex debug programs (top_dbg_ctrl.c, top_dbg_cmp.c): the known code that
 * the testbench's debugger (dv/tb/top/tb_top_irq_dbg.svh) halts, steps and triggers on, and the
 * markers through which it learns the addresses.
 *
 * dbg_target(ld, st), uncompressed so that every offset is fixed:
 *   +0x00 dbg_loop: addi a0, a0, 1
 *   +0x04           addi a1, a1, 3
 *   +0x08           beqz a2, dbg_loop    (a2 = 0 until the debugger writes it)
 *   +0x0C           addi a0, a0, 0x100   (execute trigger, enter-debug action)
 *   +0x10           lw   a3, 0(a4)       (load trigger on ld, breakpoint exception)
 *   +0x14           sw   a0, 0(a5)       (store trigger on st, breakpoint exception)
 *   +0x18           ret
 * a0, a1, a2 start at 0 on entry to the loop. The handler skips each trapped instruction.
 * Markers (memory-window stores seen by the testbench in the retirement trace), per core k
 * (0 the control core, 1 compute hart 0): DBG_MARK_LOOP(k) = address of dbg_loop,
 * DBG_MARK_LD(k) and DBG_MARK_ST(k) = ld and st.
 */
#ifndef TOP_DBG_LIB_H
#define TOP_DBG_LIB_H

#include <stdint.h>
#include "top_common.h"

#define DBG_MARK_LOOP(k) (0x80040300u + 0x10u * (unsigned)(k))
#define DBG_MARK_LD(k)   (0x80040304u + 0x10u * (unsigned)(k))
#define DBG_MARK_ST(k)   (0x80040308u + 0x10u * (unsigned)(k))
#define DBG_ST_INIT      0x5717E000u
#define DBG_LD_INIT      0x10AD0000u
#define DBG_OK           0xDB600D00u
#define DBG_DONE_ADDR    0x80040410u  /* the debugger writes DBG_DONE_VALUE by system bus access */
#define DBG_DONE_VALUE   0xD0DEB600u

uint32_t dbg_target(volatile uint32_t *ld, volatile uint32_t *st);
extern const char dbg_loop[];

__asm__(
    "  .section .text\n"
    "  .globl dbg_target\n"
    "  .globl dbg_loop\n"
    "  .align 2\n"
    "  .option push\n"
    "  .option norvc\n"
    "dbg_target:\n"
    "  mv   a4, a0\n"
    "  mv   a5, a1\n"
    "  li   a0, 0\n"
    "  li   a1, 0\n"
    "  li   a2, 0\n"
    "dbg_loop:\n"
    "  addi a0, a0, 1\n"
    "  addi a1, a1, 3\n"
    "  beqz a2, dbg_loop\n"
    "  addi a0, a0, 0x100\n"
    "  lw   a3, 0(a4)\n"
    "  sw   a0, 0(a5)\n"
    "  ret\n"
    "  .option pop\n");

/* Breakpoint-exception bookkeeping of one hart. */
struct dbg_traps {
  uint32_t count;
  uint32_t cause[2];
  uint32_t tval[2];
};

static inline void dbg_trap_record(volatile struct dbg_traps *t) {
  uint32_t cause;
  uint32_t tval;
  uint32_t epc;
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  __asm__ volatile("csrr %0, mtval" : "=r"(tval));
  __asm__ volatile("csrr %0, mepc" : "=r"(epc));
  if (t->count < 2) {
    t->cause[t->count] = cause;
    t->tval[t->count] = tval;
  }
  t->count++;
  __asm__ volatile("csrw mepc, %0" : : "r"(epc + 4u));
}

/* Runs the known code with both triggers' variables and checks the program's side: two
 * breakpoint exceptions (mcause 3), mtval the load's then the store's address, the store not
 * performed. Returns DBG_OK or an error number. */
static inline uint32_t dbg_run(volatile struct dbg_traps *t, uint32_t k,
                               volatile uint32_t *ld, volatile uint32_t *st) {
  *ld = DBG_LD_INIT;
  *st = DBG_ST_INIT;
  top_wr32(DBG_MARK_LD(k), (uint32_t)ld);
  top_wr32(DBG_MARK_ST(k), (uint32_t)st);
  top_wr32(DBG_MARK_LOOP(k), (uint32_t)dbg_loop);
  (void)dbg_target(ld, st);
  if (t->count != 2) return 0x31u + t->count;
  if (t->cause[0] != 3u || t->cause[1] != 3u) return 0x41u;
  if (t->tval[0] != (uint32_t)ld || t->tval[1] != (uint32_t)st) return 0x42u;
  if (*st != DBG_ST_INIT) return 0x43u;
  return DBG_OK;
}

#endif
