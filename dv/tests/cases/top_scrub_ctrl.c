/* top_scrub, control-core part: the background scrubbers of both caches find latent upsets
 * (instruction cache page and load-store unit page, "Background scrubber"; register page,
 * CACHE_SCRUB_CTRL). Checked:
 * - CACHE_SCRUB_CTRL reads its reset value 0x0010_0003 (both scrubbers on, interval 16), then
 *   reads back what is written;
 * - with both scrubbers off, compute hart 0 runs the compute part of top_err_cache (it reads the
 *   line ERR_DC_LINE and computes a CRC32 through the instruction cache) and is put back into
 *   reset, so no hart touches the caches again; the testbench (SCRUB_PLANT store) then inverts
 *   a data bit of one cached instruction line and a tag bit of one cached data line, and writes
 *   the addresses the events must carry into the public DTCM (SCRUB_EXP_*), then SCRUB_READY;
 * - no record appears while the scrubbers are off;
 * - with both on at interval SCRUB_INTERVAL, one ErrSrcIcacheData and one ErrSrcDcacheTag
 *   record appear, correctable, with requester kind SrcScrub and the addresses given, and no
 *   other record.
 */
#include "top_err_lib.h"
#include "top_expected.h"

#define SRC_IC_DATA      3u
#define SRC_DC_TAG       4u
#define SCRUB_PLANT      0x40000060u  /* testbench: plant the two upsets */
#define SCRUB_EXP_IC     0x180u       /* from the mailbox base: the I-cache event address */
#define SCRUB_EXP_DC     0x184u       /* the D-cache event address */
#define SCRUB_READY_OFF  0x188u
#define SCRUB_READY      0x5C5C0001u
#define SCRUB_INTERVAL   4u
#define SCRUB_CTRL_RESET 0x00100003u  /* register page: IC_EN, DC_EN, INTERVAL 16 */
/* Polls of the error records: each poll reads every bank's source (a few hundred cycles); a
 * sweep at interval 4 is 4,096 cycles in server-main and 512 in bringup-min. */
#define SCRUB_POLLS      400u

static int check_rec(uint32_t src, uint32_t addr) {
  int bank = emu_find(src, SCRUB_POLLS);
  return emu_check(bank, src, SEV_CORR, 0, addr, ANY, KIND_SCRUB, 0);
}

int main(void) {
  struct top_sys    s;
  struct top_mbox  *mb;
  volatile uint32_t *ready;
  uint32_t          crc;
  uint32_t          v;
  int               rc;
  err_trap_install();
  con_puts("top_scrub: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  mb = (struct top_mbox *)s.mbox;
  ready = (volatile uint32_t *)(s.mbox + SCRUB_READY_OFF);
  v = sysctrl_rd(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET);
  if (v != SCRUB_CTRL_RESET) {
    err_fail("CACHE_SCRUB_CTRL at reset", v, SCRUB_CTRL_RESET);
    return ERR_RC_DATA;
  }
  sysctrl_wr(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET, 0u);
  v = sysctrl_rd(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET);
  if (v != 0u) {
    err_fail("CACHE_SCRUB_CTRL off", v, 0);
    return ERR_RC_DATA;
  }
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < 8; i++) top_wr32(ERR_DC_LINE + 4u * i, ERR_DC_WORD(i));
  *ready = 0;
  mb[0].done = 0;
  emu_reset_state(err_nbanks);
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  rc = top_wait(&s, 0, &crc);
  if (rc != 0) return rc;
  if (crc != TOP_CRC_EXPECTED_0) {
    err_fail("crc32", crc, TOP_CRC_EXPECTED_0);
    return TOP_ERR_RESULT;
  }
  top_wr32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0), IDSCP_HRC_HART_CTRL_RST_MASK);
  for (uint32_t i = 0; i < 1000u; i++) {
    v = top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_STATUS_OFFSET(0));
    if ((v & IDSCP_HRC_HART_STATUS_RUNNING_MASK) == 0) break;
  }
  if ((v & IDSCP_HRC_HART_STATUS_RUNNING_MASK) != 0) {
    err_fail("HART_STATUS after reset", v, 0);
    return ERR_RC_TIMEOUT;
  }
  top_wr32(SCRUB_PLANT, 1u);
  for (uint32_t i = 0; i < 100000u && *ready != SCRUB_READY; i++) {
  }
  if (*ready != SCRUB_READY) {
    err_fail("testbench ready word", *ready, SCRUB_READY);
    return ERR_RC_TIMEOUT;
  }
  /* Scrubbers off: the upsets stay unreported (a full poll of the records). */
  if (emu_find(SRC_IC_DATA, SCRUB_POLLS / 4) >= 0 || emu_count(ANY) != 0) {
    err_fail("records with the scrubbers off", emu_count(ANY), 0);
    return ERR_RC_REC;
  }
  v = IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_IC_EN_MASK | IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_DC_EN_MASK |
      (SCRUB_INTERVAL << IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_INTERVAL_SHIFT);
  sysctrl_wr(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET, v);
  if (sysctrl_rd(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET) != v) {
    err_fail("CACHE_SCRUB_CTRL on", sysctrl_rd(IDSCP_SYSCTRL_CACHE_SCRUB_CTRL_OFFSET), v);
    return ERR_RC_DATA;
  }
  rc = check_rec(SRC_IC_DATA, top_rd32(s.mbox + SCRUB_EXP_IC));
  if (rc != 0) return rc;
  rc = check_rec(SRC_DC_TAG, top_rd32(s.mbox + SCRUB_EXP_DC));
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 2);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_scrub: all checks passed\n");
  return 0;
}
