/* top_err_lock, control-core part: the AXI4 subordinate firewall lock and register writes
 * that only the control core may make. The testbench performs each subordinate write (secure,
 * privileged) when asked (ERR_SUB_ADDR, ERR_SUB_DATA) and checks its response. Checked (AXI4
 * subordinate page, "Firewall"; register description, SUB_LOCK and the error management unit;
 * peripheral crossbar page, "Error events"):
 * - unlocked, a write to the public DTCM answers OKAY and lands;
 * - the control core sets SUB_LOCK; then a write to the ITCM and one to the private DTCM window
 *   answer SLVERR, change nothing and each log one ErrSrcSubordinate record (uncorrectable,
 *   the burst address, syndrome SLVERR = 2, requester SrcAxiSub); a public DTCM write still
 *   answers OKAY and lands, with no record;
 * - subordinate writes to the error management unit's CORR_THRESH and to SUB_LOCK (0) answer
 *   SLVERR, change nothing and log ErrSrcPeriph (the register address, requester SrcAxiSub).
 */
#include "top_err_lib.h"

extern char __bss_end[];

static int one(uint32_t mbox, uint32_t addr, uint32_t data, uint32_t slverr, uint32_t src,
               uint32_t rec_addr) {
  int      resp;
  int      rc;
  int      bank;
  emu_reset_state(err_nbanks);
  resp = err_sub_write(mbox, addr, data, slverr);
  if (resp < 0) return ERR_RC_SUB;
  if ((uint32_t)resp != (slverr ? 2u : 0u)) {
    err_fail("subordinate response", (uint32_t)resp, slverr ? 2u : 0u);
    return ERR_RC_SUB;
  }
  if (!slverr) return emu_check_n(ANY, 0);
  bank = emu_find(src, 100);
  rc = emu_check(bank, src, SEV_UNCORR, 0, rec_addr, (src == SRC_SUB) ? 2u : 0u, KIND_SUB, ANY);
  if (rc != 0) return rc;
  return emu_check_n(ANY, 1);
}

int main(void) {
  struct top_sys s;
  uint32_t       itcm;
  uint32_t       priv;
  uint32_t       pub;
  uint32_t       v;
  int            rc;
  err_trap_install();
  con_puts("top_err_lock: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  itcm = s.itcm_bytes - 0x40u;
  priv = ((uint32_t)__bss_end + 0x1Fu) & ~0xFu;  /* private window, below the stack */
  pub = s.mbox + 0x280u;
  top_wr32(s.mbox + ERR_REPLY_OFF, 0);
  err_sw(itcm, 0xC0DE0001u);
  err_sw(priv, 0xC0DE0002u);
  err_sw(pub, 0xC0DE0003u);

  con_puts("unlocked: public DTCM write\n");
  rc = one(s.mbox, pub, 0x1111AAAAu, 0, 0, 0);
  if (rc != 0) return rc;
  if ((v = err_lw(pub)) != 0x1111AAAAu) {
    err_fail("public word", v, 0x1111AAAAu);
    return ERR_RC_DATA;
  }

  sysctrl_wr(IDSCP_SYSCTRL_SUB_LOCK_OFFSET, IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK);
  if ((v = sysctrl_rd(IDSCP_SYSCTRL_SUB_LOCK_OFFSET)) != IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK) {
    err_fail("SUB_LOCK", v, IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK);
    return ERR_RC_DATA;
  }
  con_puts("locked: ITCM write\n");
  rc = one(s.mbox, itcm, 0xBAD00001u, 1, SRC_SUB, itcm);
  if (rc != 0) return rc;
  con_puts("locked: private DTCM write\n");
  rc = one(s.mbox, priv, 0xBAD00002u, 1, SRC_SUB, priv);
  if (rc != 0) return rc;
  con_puts("locked: public DTCM write\n");
  rc = one(s.mbox, pub, 0x2222BBBBu, 0, 0, 0);
  if (rc != 0) return rc;
  con_puts("subordinate write to CORR_THRESH\n");
  rc = one(s.mbox, EMU(IDSCP_EMU_CORR_THRESH_OFFSET(0)), 0x1234u, 1, SRC_PERIPH,
           EMU(IDSCP_EMU_CORR_THRESH_OFFSET(0)));
  if (rc != 0) return rc;
  con_puts("subordinate write to SUB_LOCK\n");
  rc = one(s.mbox, IDSCP_SYSCTRL_BASE + IDSCP_SYSCTRL_SUB_LOCK_OFFSET, 0, 1, SRC_PERIPH,
           IDSCP_SYSCTRL_BASE + IDSCP_SYSCTRL_SUB_LOCK_OFFSET);
  if (rc != 0) return rc;

  if ((v = err_lw(itcm)) != 0xC0DE0001u) {
    err_fail("ITCM word after the refused write", v, 0xC0DE0001u);
    return ERR_RC_DATA;
  }
  if ((v = err_lw(priv)) != 0xC0DE0002u) {
    err_fail("private word after the refused write", v, 0xC0DE0002u);
    return ERR_RC_DATA;
  }
  if ((v = err_lw(pub)) != 0x2222BBBBu) {
    err_fail("public word", v, 0x2222BBBBu);
    return ERR_RC_DATA;
  }
  if ((v = emu_rd(IDSCP_EMU_CORR_THRESH_OFFSET(0))) != 0) {
    err_fail("CORR_THRESH after the refused write", v, 0);
    return ERR_RC_DATA;
  }
  if ((v = sysctrl_rd(IDSCP_SYSCTRL_SUB_LOCK_OFFSET)) != IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK) {
    err_fail("SUB_LOCK after the refused write", v, IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK);
    return ERR_RC_DATA;
  }
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_lock: all checks passed\n");
  return 0;
}
