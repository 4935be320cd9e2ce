/* top_err_wrongpath, control-core part: the corner case of poison for a load that a
 * mispredict flushes. In this pipeline a mispredict resolves in EX and the load-store request
 * leaves in MEM, and issue keeps a load-store operation from entering behind an unresolved one
 * of its hart (compute pipeline page, "Issue": memory ordering), so a load on a mispredicted
 * path never reaches the data cache or the bus. The testbench arms RUSER poison for
 * ERR_POISON_WORD before hart 0 runs a loop whose mispredicted last iteration holds a load of
 * that word (top_err_wrongpath_cmp.c). Checked: no trap, the correct-path loads summed right,
 * no record (a refill of the poisoned line would have logged ErrSrcBusRead); then the same
 * word loaded on the correct path takes the access fault (mcause 5, mtval the address) and is
 * logged exactly once, which shows the poison was armed throughout.
 */
#include "top_err_lib.h"
#include "top_expected.h"

int main(void) {
  struct top_sys     s;
  volatile struct err_res *res;
  volatile uint32_t *go;
  uint32_t           v;
  int                rc;
  int                bank;
  err_trap_install();
  con_puts("top_err_wrongpath: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  res = (volatile struct err_res *)(s.mbox + ERR_RES_OFF);
  go = (volatile uint32_t *)(s.mbox + ERR_GO_OFF);
  res[0].mcause = 0;
  go[0] = 0;
  top_wr32(ERR_DC_LINE, ERR_DC_WORD(0));
  top_wr32(ERR_POISON_WORD, ERR_POISON_DATA);
  emu_reset_state(err_nbanks);
  top_wr32(ERR_POISON, ERR_POISON_WORD);
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < TOP_POLL_LIMIT && res[0].mcause != ERR_READY(1); i++) {
  }
  if (res[0].mcause != ERR_READY(1)) {
    err_fail("ready marker", res[0].mcause, ERR_READY(1));
    return ERR_RC_TIMEOUT;
  }
  if (res[0].traps != 0 || res[0].value != 15u * ERR_DC_WORD(0)) {
    err_fail("traps in the loop", res[0].traps, 0);
    err_fail("sum of the correct-path loads", res[0].value, 15u * ERR_DC_WORD(0));
    return ERR_RC_DATA;
  }
  rc = emu_check_n(ANY, 0);
  if (rc != 0) return rc;
  go[0] = 1;
  rc = top_wait(&s, 0, &v);
  if (rc != 0) return rc;
  if (res[0].traps != 1 || res[0].mcause != 5u || res[0].mtval != ERR_POISON_WORD) {
    err_fail("correct-path load traps", res[0].traps, 1);
    err_fail("mcause", res[0].mcause, 5);
    err_fail("mtval", res[0].mtval, ERR_POISON_WORD);
    return ERR_RC_TRAP;
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  bank = emu_find(SRC_BUSRD, 10);
  rc = emu_check(bank, SRC_BUSRD, SEV_UNCORR, 0x10u, ANY, ANY, KIND_CACHE, ANY);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_wrongpath: all checks passed\n");
  return 0;
}
