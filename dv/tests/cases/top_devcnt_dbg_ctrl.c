/* top_devcnt_dbg, control-core part: releases every compute hart (top_devcnt_dbg_cmp.c) and
 * collects each hart's result; every hart must report DEVCNT_PASS (each counter value read
 * exactly once) while the debugger halts hart 0 and skips some of its reads. The testbench
 * checks the number of bus reads of each counter against the hart's count and the halts
 * (tb_top_devcnt_dbg.svh).
 */
#include "top_ctrl_lib.h"
#include "top_devcnt.h"

int main(void) {
  struct top_sys s;
  int            rc;
  con_puts("top_devcnt_dbg: control core running\n");
  rc = top_start(&s, 0, 0);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    uint32_t r;
    struct top_mbox *mb = (struct top_mbox *)s.mbox + h;
    rc = top_wait(&s, h, &r);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" result ");
    con_hex(r);
    con_puts(" skipped ");
    con_hex(mb->pad[1]);
    con_putc('\n');
    if ((r & 0xFFFF0000u) != DEVCNT_PASS) return DEVCNT_ERR;
  }
  con_puts("top_devcnt_dbg: pass\n");
  return 0;
}
