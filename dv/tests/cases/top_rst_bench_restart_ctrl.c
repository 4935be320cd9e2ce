/* top_rst_bench_restart, control-core part: hart restart latency under streaming traffic.
 * Harts 1 to 3 stream over their regions (top_common.h) before their CRC32 work; hart 0
 * runs its CRC32 passes. While the others stream, the control core restarts hart 0 (RESTART,
 * release at HART_RESTART_PC = the image entry, named to the testbench through
 * RST_BENCH_PC), which measures from the crossbar's acceptance of the HART_CTRL write to the
 * hart's first instruction fetch at that pc. Every result is checked at the end.
 */
#include "top_rst_lib.h"

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {2, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  int            rc;
  con_puts("top_rst_bench_restart: control core running\n");
  rc = rst_setup(&s, 3, RST_NO_HANG, 0, RST_NO_HANG, 2, 0);
  if (rc != 0) return rc;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, 1);
    if (rc != 0) return rc;
  }
  for (volatile uint32_t i = 0; i < 400u; i++) {
  }
  top_wr32(RST_BENCH_PC, TOP_CMP_ENTRY);
  rc = rst_restart(&s, 0, RST_MODE_PLAIN);
  if (rc != 0) return rc;
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_bench_restart: all harts match\n");
  return 0;
}
