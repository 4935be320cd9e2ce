/* top_rst_crc, control-core part: restart under the other harts' traffic. Every hart runs
 * CRC32 passes on its own buffer (top_rst_cmp.c). While they run, the control core restarts
 * hart 1 through the hart run controller (RESTART: quiesce, cancel, release at
 * HART_RESTART_PC), then hart 0 with RESTART_HOLD (released by clearing it), then the last
 * hart with a register-load hand-over of a context from its private DTCM window (RESTART_HOLD,
 * CONFIG with LOAD and SRC, HOLD cleared); each restart is checked to come before the hart
 * finished. Every restarted hart redoes its work from the start; at the end every hart's CRC32
 * must equal the value computed by Python's zlib (top_expected.py), its start count the number
 * of its starts, and the context hart must have seen the context's registers.
 */
#include "top_rst_lib.h"

static int midrun_restart(const struct top_sys *s, uint32_t h, uint32_t mode, uint32_t nth) {
  int rc = rst_wait_starts(s, h, nth);
  if (rc != 0) return rc;
  /* Let the hart get into its CRC32 passes, then restart it. */
  for (volatile uint32_t i = 0; i < 200u; i++) {
  }
  if (rst_mbox(s, h)->done != 0u) return RST_ERR_MIDRUN;
  con_puts("restart hart ");
  con_hex(h);
  con_puts(" mode ");
  con_hex(mode);
  con_putc('\n');
  return rst_restart(s, h, mode);
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       last;
  int            rc;
  con_puts("top_rst_crc: control core running\n");
  rc = rst_setup(&s, 4, RST_NO_HANG, 0, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  last = s.nharts - 1u;
  rc = midrun_restart(&s, 1, RST_MODE_PLAIN, 1);
  if (rc != 0) return rc;
  starts[1]++;
  rc = midrun_restart(&s, 0, RST_MODE_HOLD, 1);
  if (rc != 0) return rc;
  starts[0]++;
  rc = midrun_restart(&s, last, RST_MODE_CTX, starts[last]);
  if (rc != 0) return rc;
  starts[last]++;
  ctx[last]++;
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_crc: all harts match\n");
  return 0;
}
