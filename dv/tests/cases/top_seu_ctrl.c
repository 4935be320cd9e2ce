/* top_seu, control-core part: the CRC32 run of the SEU campaign. Every compute hart of the
 * configuration runs the table-driven CRC32 on its own buffer (top_seu_cmp.c); while they run,
 * the control core computes the bitwise CRC32 of the buffer of hart 3's pattern itself. Every
 * result is checked against the value computed at build time by Python's zlib
 * (top_expected.py); the program ends through tohost (0 passes, TOP_ERR_CRC for a wrong
 * control-core CRC32, TOP_ERR_RESULT for a wrong hart result).
 */
#include "top_ctrl_lib.h"
#include "top_expected.h"

#define SEU_CTRL_PATTERN 3u

static const uint32_t expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

/* Bitwise reflected CRC32 (polynomial 0xEDB88320) of the pattern of top_common.h. */
static uint32_t ctrl_crc32(uint32_t pattern, uint32_t len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint32_t i = 0; i < len; i++) {
    crc ^= (i * 7u + 3u + pattern) & 0xFFu;
    for (uint32_t b = 0; b < 8u; b++) {
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
  }
  return ~crc;
}

int main(void) {
  struct top_sys s;
  uint32_t       crc;
  int            rc;
  int            bad = 0;
  int            ctrl_bad = 0;
  con_puts("top_seu: control core running\n");
  rc = top_start(&s, 0, TOP_CRC_LEN);
  if (rc != 0) return rc;
  crc = ctrl_crc32(SEU_CTRL_PATTERN, TOP_CRC_LEN);
  con_puts("control core crc32 ");
  con_hex(crc);
  con_putc('\n');
  if (crc != expected[SEU_CTRL_PATTERN]) ctrl_bad = 1;
  for (uint32_t h = 0; h < s.nharts && h < 4; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" crc32 ");
    con_hex(crc);
    if (crc != expected[h]) {
      con_puts(" MISMATCH");
      bad = 1;
    }
    con_putc('\n');
  }
  if (ctrl_bad) return TOP_ERR_CRC;
  if (bad) return TOP_ERR_RESULT;
  con_puts("top_seu: all results match\n");
  return 0;
}
