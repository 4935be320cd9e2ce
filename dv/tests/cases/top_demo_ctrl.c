/* top_demo, control-core part: the demonstration of the whole complex (make run).
 * The control core probes the configuration, maps the AXI windows, writes the argument block,
 * writes compute hart 0's boot pc and releases it; hart 0 runs a table-driven CRC32 from the
 * caches (top_demo_cmp.c) and reports through its DTCM mailbox; the control core compares the
 * result with the value computed at build time by Python's zlib (top_expected.py), prints
 * through the testbench console and ends through tohost (0 passes).
 */
#include "top_ctrl_lib.h"
#include "top_expected.h"

int main(void) {
  struct top_sys s;
  uint32_t       crc;
  int            rc;
  con_puts("top_demo: control core running\n");
  rc = top_start(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  rc = top_wait(&s, 0, &crc);
  if (rc != 0) return rc;
  con_puts("hart 0 crc32 ");
  con_hex(crc);
  con_puts(" expected ");
  con_hex(TOP_CRC_EXPECTED_0);
  con_putc('\n');
  if (crc != TOP_CRC_EXPECTED_0) {
    con_puts("top_demo: crc32 mismatch\n");
    return TOP_ERR_RESULT;
  }
  con_puts("top_demo: crc32 matches\n");
  return 0;
}
