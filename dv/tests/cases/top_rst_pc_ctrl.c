/* top_rst_pc, control-core part: the pc a compute hart starts at after each kind of release
 * (the hart run controller page, "Restart sequence"; the register map, HART_BOOT_PC and
 * HART_RESTART_PC). HART_BOOT_PC is the image's entry (main stores RST_PC_BOOT_WORD), and
 * HART_RESTART_PC the restart entry that hart 0's first start publishes (it stores
 * RST_PC_RESTART_WORD; top_rst_pc_cmp.c):
 * 1. hart 0 released through RST at HART_BOOT_PC: its word becomes RST_PC_BOOT_WORD;
 * 2. hart 0 restarted by RESTART alone (HART_CTRL = FETCH_EN | RESTART): the sequence ends in
 *    IDLE with HART_CTRL = FETCH_EN and the hart running, and the word becomes
 *    RST_PC_RESTART_WORD;
 * 3. hart 0 restarted with RESTART_HOLD: the sequence stops in HELD, where the word stays 0;
 *    clearing RESTART_HOLD releases it, and the word becomes RST_PC_RESTART_WORD;
 * 4. the last hart, held in reset since the complex's reset (RST = 1, never released),
 *    restarted by RST | FETCH_EN | RESTART: no quiesce phase, the release clears RST, and its
 *    first start stores RST_PC_RESTART_WORD;
 * 5. the driver's restart (idscp_hart_restart): hart 0 with hold, released by
 *    idscp_hart_restart_release, and the last hart without; each word becomes
 *    RST_PC_RESTART_WORD.
 * Hart 0 counts one start at HART_BOOT_PC, the last hart none.
 * Before each restart the control core clears the word. The testbench checks each hart's
 * first fetch after every release and the word each start stores (tb_top_restart.svh).
 */
#include "top_rst_lib.h"
#include "top_rst_pc.h"
#include "idscp_drv.h"

#define PC_ERR_ENTRY  60  /* the restart entry was not published, or equals the boot pc */
#define PC_ERR_WORD   61  /* a start stored the wrong word (or none) */
#define PC_ERR_CTRL   62  /* HART_CTRL or HART_STATUS not as the page gives after a release */
#define PC_ERR_HELD   63  /* the word changed while the hart was held in reset */
#define PC_ERR_STARTS 64  /* a start at HART_BOOT_PC was counted where none was expected */
#define PC_ERR_DRV    65  /* a driver function returned an error */

/* Polls hart h's result word until it is nonzero; fails unless it is <want>. */
static int pc_expect_word(const struct top_sys *s, uint32_t h, uint32_t want) {
  volatile struct top_mbox *mb = (volatile struct top_mbox *)rst_mbox(s, h);
  uint32_t w = 0;
  for (uint32_t i = 0; i < TOP_POLL_LIMIT && w == 0u; i++) w = mb->result;
  con_puts("hart ");
  con_hex(h);
  con_puts(" word ");
  con_hex(w);
  con_putc('\n');
  return (w == want) ? 0 : PC_ERR_WORD;
}

/* After a release: STATE IDLE, HART_CTRL = FETCH_EN, HART_STATUS.RUNNING. */
static int pc_check_released(uint32_t h) {
  int rc = hrc_wait_state(h, RST_STATE_IDLE);
  if (rc != 0) return rc;
  if (hrc_rd(IDSCP_HRC_HART_CTRL_OFFSET(h)) != IDSCP_HRC_HART_CTRL_FETCH_EN_MASK) {
    return PC_ERR_CTRL;
  }
  if ((hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(h)) & IDSCP_HRC_HART_STATUS_RUNNING_MASK) == 0u) {
    return PC_ERR_CTRL;
  }
  return rst_check_flags(h);
}

int main(void) {
  const uint32_t run = IDSCP_HRC_HART_CTRL_FETCH_EN_MASK;
  const uint32_t restart = IDSCP_HRC_HART_CTRL_RESTART_MASK;
  const uint32_t hold = IDSCP_HRC_HART_CTRL_RESTART_HOLD_MASK;
  struct top_sys s;
  struct top_mbox *mb;
  uint32_t entry = 0;
  uint32_t last;
  int rc;
  con_puts("top_rst_pc: control core running\n");
  rc = rst_setup(&s, 1, RST_NO_HANG, 0, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  mb = rst_mbox(&s, 0);
  last = s.nharts - 1u;
  for (uint32_t h = 0; h < s.nharts; h++) rst_mbox(&s, h)->pad[1] = 0;
  /* 1. Release at HART_BOOT_PC. */
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc == 0) rc = pc_expect_word(&s, 0, RST_PC_BOOT_WORD);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < TOP_POLL_LIMIT && entry == 0u; i++) {
    entry = ((volatile struct top_mbox *)mb)->pad[1];
  }
  con_puts("restart entry ");
  con_hex(entry);
  con_putc('\n');
  if (entry == 0u || entry == TOP_CMP_ENTRY || (entry & 1u) != 0u) return PC_ERR_ENTRY;
  hrc_wr(IDSCP_HRC_HART_RESTART_PC_OFFSET(0), entry);
  hrc_wr(IDSCP_HRC_HART_RESTART_PC_OFFSET(last), entry);
  if (hrc_rd(IDSCP_HRC_HART_RESTART_PC_OFFSET(0)) != entry) return TOP_ERR_HRC;
  if (hrc_rd(IDSCP_HRC_HART_BOOT_PC_OFFSET(0)) != TOP_CMP_ENTRY) return TOP_ERR_HRC;
  /* 2. RESTART alone. */
  mb->result = 0;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart);
  rc = pc_check_released(0);
  if (rc == 0) rc = pc_expect_word(&s, 0, RST_PC_RESTART_WORD);
  if (rc != 0) return rc;
  con_puts("restart: done\n");
  /* 3. RESTART with RESTART_HOLD, released in HELD. */
  mb->result = 0;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run | restart | hold);
  rc = hrc_wait_state(0, RST_STATE_HELD);
  if (rc != 0) return rc;
  for (volatile uint32_t i = 0; i < 50u; i++) {
  }
  if (mb->result != 0u) return PC_ERR_HELD;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(0), run);
  rc = pc_check_released(0);
  if (rc == 0) rc = pc_expect_word(&s, 0, RST_PC_RESTART_WORD);
  if (rc != 0) return rc;
  con_puts("restart from HELD: done\n");
  /* 4. Restart of a hart held in reset since the complex's reset. */
  if (hrc_rd(IDSCP_HRC_HART_CTRL_OFFSET(last)) != IDSCP_HRC_HART_CTRL_RESET) return TOP_ERR_HRC;
  hrc_wr(IDSCP_HRC_HART_CTRL_OFFSET(last), IDSCP_HRC_HART_CTRL_RST_MASK | run | restart);
  rc = pc_check_released(last);
  if (rc == 0) rc = pc_expect_word(&s, last, RST_PC_RESTART_WORD);
  if (rc != 0) return rc;
  con_puts("restart of a hart in reset: done\n");
  /* 5. The driver's restart, with and without hold. */
  mb->result = 0;
  if (idscp_hart_restart(0, entry, 1) != IDSCP_DRV_OK) return PC_ERR_DRV;
  if (mb->result != 0u) return PC_ERR_HELD;
  if (idscp_hart_restart_release(0) != IDSCP_DRV_OK) return PC_ERR_DRV;
  rc = pc_check_released(0);
  if (rc == 0) rc = pc_expect_word(&s, 0, RST_PC_RESTART_WORD);
  if (rc != 0) return rc;
  rst_mbox(&s, last)->result = 0;
  if (idscp_hart_restart(last, entry, 0) != IDSCP_DRV_OK) return PC_ERR_DRV;
  rc = pc_check_released(last);
  if (rc == 0) rc = pc_expect_word(&s, last, RST_PC_RESTART_WORD);
  if (rc != 0) return rc;
  con_puts("driver restarts: done\n");
  if (rst_starts(&s, 0) != 1u || rst_starts(&s, last) != 0u) return PC_ERR_STARTS;
  con_puts("top_rst_pc: pass\n");
  return 0;
}
