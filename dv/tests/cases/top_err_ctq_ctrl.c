/* top_err_ctq, control-core part: injection into the context transfer queue (INJ_CTRL[11],
 * copy A of the next pushed entry, bit 7). The control core configures a software hand-over of
 * ERR_CTQ_WORDS words to hart 0, arms the injection, pushes the words through DATA and
 * releases hart 0, which pops them. Checked (context transfer queue page, "Error events" and
 * "Error injection"; error management unit page): the vote masks the flipped copy, so hart 0
 * pops every word unchanged; one correctable ErrSrcCtqVoter record, address the block base
 * 0x0200_2000, syndrome 0 (the first entry after reset), requester the control core; counted
 * in group 6; STATUS.VOTE_ERR set; ARM cleared.
 */
#include "top_err_lib.h"
#include "top_expected.h"

#define INJ_CTQ      11u
#define SRC_CTQ      8u
#define CTQ(off)     (IDSCP_CTQ_BASE + (off))

int main(void) {
  struct top_sys  s;
  struct err_res *res;
  uint32_t        mix = 0;
  uint32_t        v;
  int             rc;
  int             bank;
  err_trap_install();
  con_puts("top_err_ctq: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  res = (struct err_res *)(s.mbox + ERR_RES_OFF);
  res[0].value = 0;
  emu_reset_state(err_nbanks);
  top_wr32(CTQ(IDSCP_CTQ_CONFIG_OFFSET), 1u | (ERR_CTQ_WORDS << IDSCP_CTQ_CONFIG_COUNT_SHIFT));
  rc = emu_inject(INJ_CTQ, 7u, ANY);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < ERR_CTQ_WORDS; i++) {
    uint32_t w = ERR_CTQ_WORD(i);
    top_wr32(CTQ(IDSCP_CTQ_DATA_OFFSET), w);
    mix ^= (w << i) | (w >> ((32u - i) & 31u));
  }
  rc = emu_inj_done(INJ_CTQ);
  if (rc != 0) return rc;
  bank = emu_find(SRC_CTQ, 100);
  rc = emu_check(bank, SRC_CTQ, SEV_CORR, 0, IDSCP_CTQ_BASE, 0, KIND_CTRL, 0);
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  rc = emu_check_count(6, 1);
  if (rc != 0) return rc;
  v = top_rd32(CTQ(IDSCP_CTQ_STATUS_OFFSET));
  if ((v & IDSCP_CTQ_STATUS_VOTE_ERR_MASK) == 0) {
    err_fail("CTQ STATUS", v, IDSCP_CTQ_STATUS_VOTE_ERR_MASK);
    return ERR_RC_REC;
  }
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  rc = top_wait(&s, 0, &v);
  if (rc != 0) return rc;
  if (res[0].value != ERR_CTQ_WORD(0) || v != mix) {
    err_fail("first popped word", res[0].value, ERR_CTQ_WORD(0));
    err_fail("popped words (rotated XOR)", v, mix);
    return ERR_RC_DATA;
  }
  if (res[0].traps != 0) {
    err_fail("hart 0 traps", res[0].traps, 0);
    return ERR_RC_TRAP;
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_ctq: all checks passed\n");
  return 0;
}
