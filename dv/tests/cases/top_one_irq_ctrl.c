/* top_one_irq, control-core part: every compute hart runs its own kernel (top_one_irq_cmp.c);
 * once the last hart has done MH_IRQ_AT kernel units, the control core raises that hart's
 * software interrupt (the interrupt controller's MSIP of context 1 + hart) while the others
 * run. Checks: every kernel result against top_expected.py, exactly one software interrupt on
 * the last hart and none on the others, no unexpected cause. The testbench checks the same
 * from the retirement records (tb_top_mh.svh), and the retirement comparison that the
 * interrupt was enabled and pending when taken and that the other harts' streams are those of
 * the reference model.
 */
#include "top_ctrl_lib.h"
#include "top_mh.h"

int main(void) {
  struct top_sys s;
  uint32_t       t;
  int            rc;
  con_puts("top_one_irq: control core running\n");
  rc = mh_start(&s);
  if (rc != 0) return rc;
  t = s.nharts - 1u;
  rc = mh_wait_progress(&s, t, MH_IRQ_AT);
  if (rc != 0) return rc;
  top_wr32(IDSCP_INTC_BASE + IDSCP_INTC_MSIP_OFFSET(1u + t), 1);
  con_puts("msip raised for hart ");
  con_hex(t);
  con_putc('\n');
  for (uint32_t h = 0; h < s.nharts; h++) {
    struct mh_log *lg = mh_log_of(s.mbox, h);
    rc = mh_result(&s, h);
    if (rc != 0 && rc != MH_ERR_RESULT) return rc;
    con_puts(" msi ");
    con_hex(lg->msi);
    con_putc('\n');
    if (rc != 0) return rc;
    if (lg->msi != (h == t ? 1u : 0u) || lg->other != 0) return MH_ERR_IRQ;
  }
  con_puts("top_one_irq: pass\n");
  return 0;
}
