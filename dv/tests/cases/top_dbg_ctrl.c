/* top_dbg, control-core part: releases every compute hart (top_dbg_cmp.c), then runs the known
 * code of top_dbg_lib.h itself for the testbench's debugger, checks its own breakpoint
 * exceptions, then waits for compute hart 0's DBG_OK and every other hart's kernel result
 * (top_cmp_kernels.h), which must match top_expected.py although the debugger halted and
 * stepped them, and
 * for the debugger's end word (DBG_DONE_ADDR, written by system bus access).
 */
#pragma GCC optimize("Os")
#include "top_ctrl_lib.h"
#include "top_expected.h"
#include "top_dbg_lib.h"

static const uint32_t expected_crc[4] = {
  TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
};

static volatile struct dbg_traps traps;
static volatile uint32_t         ld_var;
static volatile uint32_t         st_var;

static void __attribute__((interrupt("machine"), aligned(4))) trap_handler(void) {
  dbg_trap_record(&traps);
}

int main(void) {
  struct top_sys s;
  uint32_t       v;
  int            rc;
  rc = top_start(&s, 0, TOP_CRC_LEN);
  if (rc != 0) return rc;
  __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
  v = dbg_run(&traps, 0, &ld_var, &st_var);
  con_puts("top_dbg: control core ");
  con_hex(v);
  con_putc('\n');
  if (v != DBG_OK) return (int)(0x100u + v);
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_wait(&s, h, &v);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" result ");
    con_hex(v);
    con_putc('\n');
    if (v != (h == 0 ? DBG_OK : expected_crc[h])) return TOP_ERR_RESULT;
  }
  for (uint32_t i = 0; top_rd32(DBG_DONE_ADDR) != DBG_DONE_VALUE; i++) {
    if (i > TOP_POLL_LIMIT) return TOP_ERR_TIMEOUT;
  }
  con_puts("top_dbg: all harts match, debugger done\n");
  return 0;
}
