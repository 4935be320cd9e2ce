/* top_err_badreg, compute part: hart 0 writes the error management unit's CORR_THRESH[1] and
 * its own register-file injection register INJ_CTRL[7], and reads STATUS, none of which a
 * compute hart may access; each takes an access fault, which the trap recorder skips. Reports
 * the trap count, the first trap's mcause and mtval, and the other two causes in value.
 */
#include "top_err_cmp.h"
#include "idscp_regs.h"

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  uint32_t cause0;
  uint32_t tval0;
  uint32_t cause1;
  uint32_t cause2;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  err_cmp_trap_install();
  if (h != 0) err_report(a, h, 0, 0);
  err_sw(IDSCP_EMU_BASE + IDSCP_EMU_CORR_THRESH_OFFSET(1), 0x55u);
  cause0 = err_cmp_trap[h][1];
  tval0 = err_cmp_trap[h][2];
  err_sw(IDSCP_EMU_BASE + IDSCP_EMU_INJ_CTRL_OFFSET(7), 0x2001u);
  cause1 = err_cmp_trap[h][1];
  (void)err_lw(IDSCP_EMU_BASE + IDSCP_EMU_STATUS_OFFSET);
  cause2 = err_cmp_trap[h][1];
  err_cmp_trap[h][1] = cause0;
  err_cmp_trap[h][2] = tval0;
  err_report(a, h, 0, (cause1 << 8) | cause2);
}
