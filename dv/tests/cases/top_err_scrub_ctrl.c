/* top_err_scrub, control-core part: the background scrubber at the top level. Single errors
 * (one inverted check bit each, syndrome 1 << k) are injected into two words of each DTCM bank
 * and two ITCM words, which are then not read; the scrubber is enabled through system
 * control's SCRUB_CTRL (EN, INTERVAL 1) and the program collects records until every word was
 * reported. Checked (TCM page, "Background scrubber"; error management unit page): each word
 * logged exactly once as ErrSrcScrub, correctable, its word byte address and syndrome,
 * requester SrcScrub, counted in group 7 and not in groups 0 and 1; then, with the scrubber
 * off, every word reads back its data with no new record (it was corrected in memory).
 */
#include "top_err_lib.h"

#define NWORDS 6u

struct word {
  uint32_t inj;
  uint32_t addr;
  uint32_t bit;
  uint32_t syn;
  uint32_t data;
  uint32_t seen;
};

int main(void) {
  struct top_sys s;
  struct word    w[NWORDS];
  uint32_t       t;
  uint32_t       itcm;
  uint32_t       found = 0;
  uint32_t       total = 0;
  uint32_t       v;
  uint32_t       interval;
  uint32_t       polls;
  int            rc;
  err_trap_install();
  con_puts("top_err_scrub: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  t = s.mbox + 0x300u;
  itcm = s.itcm_bytes - 0x40u;
  w[0] = (struct word){INJ_DTCM0, t + 0x00u, 32u + 0u, 1u << 0, 0x11111111u, 0};
  w[1] = (struct word){INJ_DTCM0, t + 0x80u, 32u + 4u, 1u << 4, 0x22222222u, 0};
  w[2] = (struct word){INJ_DTCM1, t + 0x04u, 32u + 1u, 1u << 1, 0x33333333u, 0};
  w[3] = (struct word){INJ_DTCM1, t + 0xC4u, 32u + 6u, 1u << 6, 0x44444444u, 0};
  w[4] = (struct word){INJ_ITCM, itcm + 0x00u, 64u + 2u, 1u << 2, 0x55555555u, 0};
  w[5] = (struct word){INJ_ITCM, itcm + 0x18u, 64u + 7u, 1u << 7, 0x66666666u, 0};
  emu_reset_state(err_nbanks);
  for (uint32_t i = 0; i < NWORDS; i++) {
    rc = emu_inject(w[i].inj, w[i].bit, ANY);
    if (rc != 0) return rc;
    err_sw(w[i].addr, w[i].data);
    rc = emu_inj_done(w[i].inj);
    if (rc != 0) return rc;
  }
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;

  /* Interval 1 in server-main (eight banks hold every record); 64 in bringup-min, whose two
   * banks must be freed by this loop between two reports (the words lie at least eight words
   * apart in each bank, and the three banks sweep in parallel). */
  interval = (err_nbanks == 8u) ? 1u : 64u;
  sysctrl_wr(IDSCP_SYSCTRL_SCRUB_CTRL_OFFSET,
             (interval << IDSCP_SYSCTRL_SCRUB_CTRL_INTERVAL_SHIFT) |
                 IDSCP_SYSCTRL_SCRUB_CTRL_EN_MASK);
  /* Collect records as they come; each is checked and freed. */
  for (uint32_t poll = 0; poll < 20000u && found < NWORDS; poll++) {
    for (uint32_t b = 0; b < err_nbanks; b++) {
      uint32_t src = emu_rd(IDSCP_EMU_REC_SOURCE_OFFSET(b));
      uint32_t addr;
      uint32_t i;
      if ((src & IDSCP_EMU_REC_SOURCE_VALID_MASK) == 0) continue;
      addr = emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET(b));
      for (i = 0; i < NWORDS; i++) {
        uint32_t word_addr = w[i].addr & ((w[i].inj == INJ_ITCM) ? ~7u : ~3u);
        if (addr == word_addr) break;
      }
      if (i == NWORDS) {
        err_fail("record for an unexpected address", addr, 0);
        return ERR_RC_REC;
      }
      rc = emu_check((int)b, SRC_SCRUB, SEV_CORR, 0, ANY, w[i].syn, KIND_SCRUB, ANY);
      if (rc != 0) return rc;
      if (w[i].seen != 0) {
        err_fail("second record for word", addr, 0);
        return ERR_RC_REC;
      }
      w[i].seen = 1;
      found++;
      total++;
      emu_clear((int)b);
    }
  }
  if (found != NWORDS || (emu_rd(IDSCP_EMU_STATUS_OFFSET) & IDSCP_EMU_STATUS_OVERFLOW_MASK)) {
    err_fail("STATUS", emu_rd(IDSCP_EMU_STATUS_OFFSET), 0);
    err_fail("words reported by the scrubber", found, NWORDS);
    return ERR_RC_TIMEOUT;
  }
  /* Let the sweep pass each word again (server-main: one DTCM bank sweep is 16,384 reads at
   * interval 1; bringup-min: 512 reads at interval 64), so that a word not corrected in
   * memory would be logged again: one poll of every bank takes more than 40 cycles. */
  polls = (err_nbanks == 8u) ? 500u : 4000u;
  for (uint32_t i = 0; i < polls; i++) {
    if (emu_count(ANY) != 0) {
      err_fail("records after every word was reported", emu_count(ANY), 0);
      return ERR_RC_REC;
    }
  }
  sysctrl_wr(IDSCP_SYSCTRL_SCRUB_CTRL_OFFSET, 0);
  v = emu_rd(IDSCP_EMU_STATUS_OFFSET);
  if ((v & IDSCP_EMU_STATUS_OVERFLOW_MASK) != 0) {
    err_fail("STATUS.OVERFLOW", v, 0);
    return ERR_RC_REC;
  }
  rc = emu_check_count(7, NWORDS);
  if (rc != 0) return rc;
  rc = emu_check_count(0, 0);
  if (rc != 0) return rc;
  rc = emu_check_count(1, 0);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < NWORDS; i++) {
    v = err_lw(w[i].addr);
    if (v != w[i].data) {
      err_fail("scrubbed word", v, w[i].data);
      return ERR_RC_DATA;
    }
  }
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;
  rc = emu_check_count(0, 0);
  if (rc != 0) return rc;
  rc = emu_check_count(1, 0);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_scrub: all checks passed\n");
  return 0;
}
