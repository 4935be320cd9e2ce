/* top_rst_rand, control-core part: random restarts injected into the multi-hart CRC32 runs.
 * A linear congruential generator with a fixed seed chooses, for each of RAND_RESTARTS
 * restarts, the hart, the delay after that hart's latest start and the way (RESTART alone,
 * RESTART_HOLD, or a register-load hand-over of a context). Every hart's CRC32 is then
 * compared with the zlib value, its start count with the number of its starts and its count
 * of context starts with the number of hand-overs it got.
 */
#include "top_rst_lib.h"

#define RAND_RESTARTS 10u
#define RAND_SEED     0x1D5C0A7Bu

static uint32_t lcg;

static uint32_t next_rand(void) {
  lcg = lcg * 1103515245u + 12345u;
  return lcg >> 16;
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  int            rc;
  con_puts("top_rst_rand: control core running\n");
  lcg = RAND_SEED;
  rc = rst_setup(&s, 3, RST_NO_HANG, 0, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t n = 0; n < RAND_RESTARTS; n++) {
    uint32_t h = next_rand() & (s.nharts - 1u);
    uint32_t delay = next_rand() & 0x3FFu;
    uint32_t mode = next_rand() % 3u;
    rc = rst_wait_starts(&s, h, starts[h]);
    if (rc != 0) return rc;
    for (volatile uint32_t i = 0; i < delay; i++) {
    }
    con_puts("restart hart ");
    con_hex(h);
    con_puts(" mode ");
    con_hex(mode);
    con_puts(" delay ");
    con_hex(delay);
    con_putc('\n');
    rc = rst_restart(&s, h, mode);
    if (rc != 0) return rc;
    starts[h]++;
    if (mode == RST_MODE_CTX) ctx[h]++;
  }
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_rand: all harts match\n");
  return 0;
}
