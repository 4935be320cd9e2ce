/* top_fepar, compute part (hart 0 only): FEPAR_RUNS CRC32 runs of the hart's buffer (each
 * builds the 256-entry table with a bitwise loop, then walks the buffer: branchy loops that
 * write and read the BTB and the gshare pattern table all the time). After the first run it
 * writes the run count into the result block of hart 1 (unused here), which the control core
 * waits for before it arms the predictor injection, so that the injection takes a write of
 * the loops. It reports the first run's CRC and, in value, a bit per later run whose CRC
 * differed from it.
 */
#include "top_err_cmp.h"

#define FEPAR_RUNS 4u

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  volatile struct err_res        *res;
  uint32_t                        h = hart_index();
  uint32_t                        crc0;
  uint32_t                        bad = 0;
  if (h != 0 || a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  err_cmp_trap_install();
  res  = (volatile struct err_res *)(a->mbox + ERR_RES_OFF);
  crc0 = err_crc(h, a->len);
  res[1].value = 1u;
  for (uint32_t r = 1; r < FEPAR_RUNS; r++) {
    if (err_crc(h, a->len) != crc0) bad |= 1u << r;
    res[1].value = r + 1u;
  }
  err_report(a, h, crc0, bad);
}
