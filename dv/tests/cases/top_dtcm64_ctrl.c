/* top_dtcm64, control-core part: releases compute hart 0 (top_dtcm64_cmp.c) and, until the
 * hart reports, writes the shared DTCM block with the pairs (k, ~k), word 0 first, each word
 * with its own 32-bit store. Checks the hart's counts: no torn block read, every SD read back,
 * and at least DT_WRITE_MIN pairs written while the hart read (see top_dtcm64.h). The testbench
 * checks every 8-byte DTCM request of the compute port and its response (tb_top_dtcm64.svh).
 */
#include "top_ctrl_lib.h"
#include "top_dtcm64.h"

int main(void) {
  struct top_sys     s;
  struct top_mbox   *mb;
  volatile uint32_t *blk;
  uint32_t           k = 0;
  int                rc;
  con_puts("top_dtcm64: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  blk    = (volatile uint32_t *)(s.mbox + DT_SHARED_OFF);
  blk[0] = 0;
  blk[1] = ~0u;
  rc = top_start(&s, 1, 0);
  if (rc != 0) return rc;
  mb = (struct top_mbox *)s.mbox;
  while (mb[0].done != TOP_DONE(0) && k < DT_WRITE_LIMIT) {
    k++;
    blk[0] = k;
    blk[1] = ~k;
  }
  if (mb[0].done != TOP_DONE(0)) return TOP_ERR_TIMEOUT;
  con_puts("pairs written ");
  con_hex(k);
  con_puts(" torn ");
  con_hex(mb[0].result);
  con_puts(" between ");
  con_hex(mb[0].pad[0]);
  con_puts(" sd_bad ");
  con_hex(mb[0].pad[1]);
  con_putc('\n');
  if (mb[0].result != 0) return DT_ERR_TORN;
  if (mb[0].pad[1] != 0) return DT_ERR_SD;
  if (k < DT_WRITE_MIN) return DT_ERR_FEW;
  con_puts("top_dtcm64: pass\n");
  return 0;
}
