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
#include "top_expected.h"
#include "top_mh.h"

static const uint32_t expected[4] = {
  TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
};

int main(void) {
  struct top_sys s;
  uint32_t       t;
  uint32_t       i;
  int            rc;
  con_puts("top_one_irq: control core running\n");
  /* Logs and start counts are cleared before any hart is released. */
  rc = top_probe(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    struct mh_log *lg = mh_log_of(s.mbox, h);
    ((struct top_mbox *)s.mbox + h)->pad[0] = 0;
    lg->ready = 0;
    lg->progress = 0;
    lg->msi = 0;
    lg->other = 0;
    lg->fencei = 0;
  }
  rc = top_start(&s, 0, 0);
  if (rc != 0) return rc;
  t = s.nharts - 1u;
  for (i = 0; i < TOP_POLL_LIMIT && mh_log_of(s.mbox, t)->progress < MH_IRQ_AT; i++) {
  }
  if (i == TOP_POLL_LIMIT) return MH_ERR_WAIT;
  top_wr32(IDSCP_INTC_BASE + IDSCP_INTC_MSIP_OFFSET(1u + t), 1);
  con_puts("msip raised for hart ");
  con_hex(t);
  con_putc('\n');
  for (uint32_t h = 0; h < s.nharts; h++) {
    uint32_t       r;
    struct mh_log *lg = mh_log_of(s.mbox, h);
    rc = top_wait(&s, h, &r);
    if (rc != 0) return rc;
    con_puts("hart ");
    con_hex(h);
    con_puts(" result ");
    con_hex(r);
    con_puts(" msi ");
    con_hex(lg->msi);
    con_putc('\n');
    if (r != expected[h]) return MH_ERR_RESULT;
    if (lg->msi != (h == t ? 1u : 0u) || lg->other != 0) return MH_ERR_IRQ;
  }
  con_puts("top_one_irq: pass\n");
  return 0;
}
