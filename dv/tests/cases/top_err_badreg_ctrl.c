/* top_err_badreg, control-core part: error management unit registers written or read by a
 * requester without the right (error management unit page, "Registers"; peripheral crossbar
 * page, "Error events"). Compute hart 0 writes CORR_THRESH[1] and INJ_CTRL[7] and reads
 * STATUS: three access faults (store 7 with mtval the address, store 7, load 5), nothing
 * changed (CORR_THRESH[1] and INJ_CTRL[7] read zero), ErrSrcPeriph records (uncorrectable,
 * the register address, requester {SrcHart, 0}), the first in the lowest bank. The AXI4
 * subordinate's writes are covered by top_err_lock.
 */
#include "top_err_lib.h"
#include "top_expected.h"

int main(void) {
  struct top_sys  s;
  struct err_res *res;
  uint32_t        v;
  int             rc;
  uint32_t        n;
  err_trap_install();
  con_puts("top_err_badreg: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  res = (struct err_res *)(s.mbox + ERR_RES_OFF);
  res[0].traps = 0xFFFFFFFFu;
  emu_reset_state(err_nbanks);
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  rc = top_wait(&s, 0, &v);
  if (rc != 0) return rc;
  if (res[0].traps != 3 || res[0].mcause != 7u ||
      res[0].mtval != EMU(IDSCP_EMU_CORR_THRESH_OFFSET(1)) || res[0].value != ((7u << 8) | 5u)) {
    err_fail("hart 0 traps", res[0].traps, 3);
    err_fail("first mcause", res[0].mcause, 7);
    err_fail("first mtval", res[0].mtval, EMU(IDSCP_EMU_CORR_THRESH_OFFSET(1)));
    err_fail("second and third mcause", res[0].value, (7u << 8) | 5u);
    return ERR_RC_TRAP;
  }
  if ((v = emu_rd(IDSCP_EMU_CORR_THRESH_OFFSET(1))) != 0) {
    err_fail("CORR_THRESH[1]", v, 0);
    return ERR_RC_DATA;
  }
  if ((v = emu_rd(IDSCP_EMU_INJ_CTRL_OFFSET(INJ_RF0))) != 0) {
    err_fail("INJ_CTRL[7]", v, 0);
    return ERR_RC_INJ;
  }
  n = (err_nbanks < 3u) ? err_nbanks : 3u;
  rc = emu_check_n(SRC_PERIPH, n);
  if (rc != 0) return rc;
  rc = emu_check(0, SRC_PERIPH, SEV_UNCORR, 0, EMU(IDSCP_EMU_CORR_THRESH_OFFSET(1)), 0,
                 KIND_HART, 0);
  if (rc != 0) return rc;
  rc = emu_check(1, SRC_PERIPH, SEV_UNCORR, 0, EMU(IDSCP_EMU_INJ_CTRL_OFFSET(INJ_RF0)), 0,
                 KIND_HART, 0);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_badreg: all checks passed\n");
  return 0;
}
