/* top_rst_bench_bcast, control-core part: the context broadcast of the performance target
 * (context transfer queue page, "Meeting the 200-cycle target"): a 32-word context from the
 * private DTCM window to every hart, CONFIG with HART_MASK all harts, COUNT 32, BCAST, LOAD
 * and SRC, once with the harts idle (finished, waiting in WFI, nothing in flight) and once
 * with them running their CRC32 loop. Before each CONFIG write the restart pc goes to the
 * testbench (RST_BENCH_PC), which measures from the crossbar's acceptance of the write to the
 * last hart's first instruction fetch at that pc. The harts resume at rst_bench_entry and
 * redo their work; every result is checked at the end.
 */
#include "top_rst_lib.h"

static int broadcast(const struct top_sys *s, uint32_t mask) {
  uint32_t pc = rst_mbox(s, 0)->pad[1];
  rst_build_ctx(0, pc);
  top_wr32(RST_BENCH_PC, pc);
  rst_ctx_start(mask);
  return rst_ctq_wait();
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {3, 3, 3, 3};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       crc;
  uint32_t       mask;
  int            rc;
  con_puts("top_rst_bench_bcast: control core running\n");
  rc = rst_setup(&s, 2, RST_NO_HANG, 0, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  mask = (1u << s.nharts) - 1u;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
  }
  for (volatile uint32_t i = 0; i < 50u; i++) {
  }
  rc = broadcast(&s, mask);
  if (rc != 0) return rc;
  con_puts("idle broadcast done\n");
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, 2);
    if (rc != 0) return rc;
  }
  for (volatile uint32_t i = 0; i < 300u; i++) {
  }
  rc = broadcast(&s, mask);
  if (rc != 0) return rc;
  con_puts("running broadcast done\n");
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_bench_bcast: all harts match\n");
  return 0;
}
