/* top_boot: boot only. The control core, boot-loaded over the AXI4 subordinate, checks the
 * identification and configuration registers, the reset values of the hart run controller,
 * the AXI window registers, DTCM words inside and outside its private window, and computes a
 * CRC32 of the common test message compared with the value from Python's zlib
 * (sw/lib/gen_crc32_expected.py); it prints through the testbench console and ends through
 * tohost (0 passes). No compute hart is released; there is no compute image.
 */
#include "top_ctrl_lib.h"
#include "crc32_expected.h"

/* Outside the private window's small data area (the .shared section of sw/link/ctrl.ld). */
static uint8_t  msg[CRC_LEN] __attribute__((section(".shared")));
static uint32_t table[256] __attribute__((section(".shared")));
extern uint32_t test_scratch[];  /* crt0: 256 bytes in the private window */

static int check_dtcm(uint32_t addr) {
  static const uint32_t pattern[3] = {0x5A5AA5A5u, 0x0123FEDCu, 0xFFFF0000u};
  for (int i = 0; i < 3; i++) {
    top_wr32(addr, pattern[i]);
    if (top_rd32(addr) != pattern[i]) return TOP_ERR_DTCM;
  }
  /* byte and half-word stores merge into the word */
  *(volatile uint8_t *)(addr + 1) = 0x77u;
  *(volatile uint16_t *)(addr + 2) = 0x1234u;
  if (top_rd32(addr) != 0x12347700u) return TOP_ERR_DTCM;
  return 0;
}

int main(void) {
  struct top_sys s;
  uint32_t       crc;
  int            rc;
  con_puts("top_boot: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  con_puts("config ");
  con_hex(s.config);
  con_putc('\n');
  for (uint32_t h = 0; h < s.nharts; h++) {
    if (top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(h)) != IDSCP_HRC_HART_CTRL_RESET ||
        top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_BOOT_PC_OFFSET(h)) !=
            IDSCP_HRC_HART_BOOT_PC_RESET) {
      return TOP_ERR_HRC;
    }
  }
  if (sysctrl_rd(IDSCP_SYSCTRL_DEV_WIN_BASE_OFFSET) != IDSCP_SYSCTRL_DEV_WIN_BASE_RESET ||
      sysctrl_rd(IDSCP_SYSCTRL_MEM_WIN_BASE_OFFSET) != IDSCP_SYSCTRL_MEM_WIN_BASE_RESET) {
    return TOP_ERR_WINDOW;
  }
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = check_dtcm((uint32_t)&test_scratch[4]);  /* private window */
  if (rc != 0) return rc;
  rc = check_dtcm(s.mbox);                 /* first word of the shared part */
  if (rc != 0) return rc;
  rc = check_dtcm(0x00100000u + s.dtcm_bytes - 4u);  /* last DTCM word */
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < CRC_LEN; i++) msg[i] = (uint8_t)(i * 7u + 3u);
  top_crc32_table(table);
  crc = top_crc32(table, msg, CRC_LEN);
  con_puts("crc32 ");
  con_hex(crc);
  con_putc('\n');
  if (crc != CRC_EXPECTED) return TOP_ERR_CRC;
  con_puts("top_boot: self-check passed\n");
  return 0;
}
