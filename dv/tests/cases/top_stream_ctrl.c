/* top_stream, control-core part: releases every compute hart of the configuration to run the
 * streaming-load kernel (top_stream_cmp.c), waits for each hart's mailbox and prints the sums.
 * The testbench checks each sum against its own memory model (the hart's mailbox store seen
 * in the retirement trace) and measures the read bandwidth; see doc/testplan.rst.
 */
#include "top_ctrl_lib.h"

int main(void) {
  struct top_sys s;
  uint32_t       sum;
  int            rc;
  con_puts("top_stream: control core running\n");
  rc = top_start(&s, 0, TOP_STREAM_BYTES);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_wait(&s, h, &sum);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" sum ");
    con_hex(sum);
    con_putc('\n');
  }
  con_puts("top_stream: all harts reported\n");
  return 0;
}
