/* top_fepar, control-core part: injection into the compute front end's predictor arrays
 * (INJ_CTRL[13]). Two rounds: the error management unit cleared, compute hart 0 released on
 * top_fepar_cmp, its first CRC32 run awaited (the progress word in hart 1's result block), the
 * injection armed with one bit, ARM awaited to clear, the hart's report awaited, hart 0 put
 * back into reset. Checked (compute front end page, "Error events"; error management unit
 * page, "Mapping of the architecture's error table to records" and "Error injection"):
 * - BTB, bit 3 (target bit 4 of the next BTB entry written) and pattern table, bit 67 (bit 3,
 *   counter 1, of the next row written): the CRC32 of every run is right and the hart takes
 *   no trap (the bad entry only costs a mispredict); exactly one record, ErrSrcBtb,
 *   correctable, REC_ADDR_LO an entry index below the BTB size (32 in server-main, 8 in
 *   bringup-min) or a row index below the row count (128, 32), REC_ADDR_HI 0, syndrome 0x01
 *   (BTB) or 0x02 (pattern table), requester {SrcHart, 0}; counted once in group 7.
 */
#include "top_err_lib.h"
#include "top_expected.h"

#define INJ_BTB    13u
#define SRC_BTB    16u
#define GROUP_OTHER 7u

static int round_for(const struct top_sys *s, const char *name, uint32_t bit, uint32_t syn,
                     uint32_t nidx) {
  struct top_mbox *mb = (struct top_mbox *)s->mbox;
  struct err_res  *res = (struct err_res *)(s->mbox + ERR_RES_OFF);
  uint32_t         crc;
  uint32_t         v;
  uint32_t         i;
  int              rc;
  int              bank;
  con_puts(name);
  con_putc('\n');
  mb[0].done    = 0;
  res[0].traps  = 0xFFFFFFFFu;
  res[1].value  = 0;
  emu_reset_state(err_nbanks);
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  for (i = 0; i < TOP_POLL_LIMIT && res[1].value == 0; i++) {
  }
  if (res[1].value == 0) {
    err_fail("first CRC32 run of hart 0", 0, 1);
    return ERR_RC_TIMEOUT;
  }
  rc = emu_inject(INJ_BTB, bit, ANY);
  if (rc != 0) return rc;
  for (i = 0; i < 1000u; i++) {
    if ((emu_rd(IDSCP_EMU_INJ_CTRL_OFFSET(INJ_BTB)) & IDSCP_EMU_INJ_CTRL_ARM_MASK) == 0) break;
  }
  rc = emu_inj_done(INJ_BTB);
  if (rc != 0) return rc;
  rc = top_wait(s, 0, &crc);
  if (rc != 0) return rc;
  if (crc != TOP_CRC_EXPECTED_0) {
    err_fail("crc32", crc, TOP_CRC_EXPECTED_0);
    return TOP_ERR_RESULT;
  }
  if (res[0].value != 0) {
    err_fail("runs with another CRC32 (mask)", res[0].value, 0);
    return ERR_RC_DATA;
  }
  if (res[0].traps != 0) {
    err_fail("hart 0 traps", res[0].traps, 0);
    return ERR_RC_TRAP;
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  bank = emu_find(SRC_BTB, 10);
  rc = emu_check(bank, SRC_BTB, SEV_CORR, 0, ANY, syn, KIND_HART, 0);
  if (rc != 0) return rc;
  v = emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET((uint32_t)bank));
  if (v >= nidx) {
    err_fail("REC_ADDR_LO (entry or row index)", v, nidx - 1u);
    return ERR_RC_REC;
  }
  rc = emu_check_count(GROUP_OTHER, 1);
  if (rc != 0) return rc;
  top_wr32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0), IDSCP_HRC_HART_CTRL_RST_MASK);
  for (i = 0; i < 1000u; i++) {
    v = top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_STATUS_OFFSET(0));
    if ((v & IDSCP_HRC_HART_STATUS_RUNNING_MASK) == 0) return 0;
  }
  err_fail("HART_STATUS after reset", v, 0);
  return ERR_RC_TIMEOUT;
}

int main(void) {
  struct top_sys s;
  int            rc;
  uint32_t       server;
  err_trap_install();
  con_puts("top_fepar: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  server     = (s.nharts == 4);
  err_nbanks = server ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  rc = round_for(&s, "BTB, bit 3", 3u, 0x01u, server ? 32u : 8u);
  if (rc != 0) return rc;
  rc = round_for(&s, "pattern table, bit 67", 67u, 0x02u, server ? 128u : 32u);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_fepar: all checks passed\n");
  return 0;
}
