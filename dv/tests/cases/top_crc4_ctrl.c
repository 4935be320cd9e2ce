/* top_crc4, control-core part: every compute hart of the configuration runs the table-driven
 * CRC32 in parallel on its own buffer (top_crc4_cmp.c); the control core releases them all,
 * then checks each hart's mailbox against the value computed at build time by Python's zlib
 * (top_expected.py) and ends through tohost (0 passes).
 */
#include "top_ctrl_lib.h"
#include "top_expected.h"

static const uint32_t expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

int main(void) {
  struct top_sys s;
  uint32_t       crc;
  int            rc;
  int            bad = 0;
  con_puts("top_crc4: control core running\n");
  rc = top_start(&s, 0, TOP_CRC_LEN);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts && h < 4; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" crc32 ");
    con_hex(crc);
    if (crc != expected[h]) {
      con_puts(" expected ");
      con_hex(expected[h]);
      con_puts(" MISMATCH");
      bad = 1;
    }
    con_putc('\n');
  }
  if (bad) return TOP_ERR_RESULT;
  con_puts("top_crc4: all harts match\n");
  return 0;
}
