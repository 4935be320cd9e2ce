/* top_rst_held, control-core part: abort of a register-load broadcast in mid-transfer
 * (context transfer queue page, "Abort", the corner case "an abort mid-broadcast after one
 * hart has consumed half the context"). While the harts compute, the control core starts a
 * 32-word broadcast with LOAD and SRC to every hart and aborts it a few dozen cycles later,
 * while the loaders write. Every hart with a register written must then be held halted
 * (STATUS.HELD) and no hart may resume with part of the context; harts with nothing written
 * continue their own work. Each held hart is recovered, alternately, by a new register-load
 * hand-over of its own context (it resumes at the context entry with its registers) or by a
 * restart through the hart run controller; either must clear its HELD bit. At the end every
 * hart's CRC32, start count and context count are checked.
 */
#include "top_rst_lib.h"

#define HELD_ERR_NONE 50  /* the abort left no hart held: it came too late or too early */
#define HELD_ERR_LEFT 51  /* a recovery did not clear the hart's HELD bit */

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       all;
  uint32_t       held;
  uint32_t       st;
  uint32_t       n = 0;
  int            rc;
  con_puts("top_rst_held: control core running\n");
  rc = rst_setup(&s, 3, RST_NO_HANG, 0, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  all = (1u << s.nharts) - 1u;
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, 1);
    if (rc != 0) return rc;
  }
  for (volatile uint32_t i = 0; i < 100u; i++) {
  }
  rst_build_ctx(0, rst_info(&s, 0)->entry);
  rst_ctx_start(all);
  /* About 30 cycles: the loaders are then writing registers (the broadcast takes about 75). */
  __asm__ volatile(".rept 30\n nop\n .endr" ::: "memory");
  ctq_wr(IDSCP_CTQ_ABORT_OFFSET, 1);
  /* The loaders finish the request in flight, then hold their harts. */
  for (volatile uint32_t i = 0; i < 20u; i++) {
  }
  st = ctq_rd(IDSCP_CTQ_STATUS_OFFSET);
  held = (st & IDSCP_CTQ_STATUS_HELD_MASK) >> IDSCP_CTQ_STATUS_HELD_SHIFT;
  con_puts("status after the abort ");
  con_hex(st);
  con_putc('\n');
  if ((st & IDSCP_CTQ_STATUS_BUSY_MASK) != 0u) return RST_ERR_CTQ;
  if (held == 0u) return HELD_ERR_NONE;
  for (uint32_t h = 0; h < s.nharts; h++) {
    if ((held & (1u << h)) == 0u) continue;
    if ((hrc_rd(IDSCP_HRC_HART_STATUS_OFFSET(h)) & IDSCP_HRC_HART_STATUS_HALTED_MASK) == 0u) {
      con_puts("held hart not halted\n");
      return HELD_ERR_LEFT;
    }
    if ((n & 1u) == 0u) {
      con_puts("held hart ");
      con_hex(h);
      con_puts(": new hand-over\n");
      rst_build_ctx(h, rst_info(&s, h)->entry);
      rst_ctx_start(1u << h);
      rc = rst_ctq_wait_held(1u << h);
      if (rc != 0) return rc;
      ctx[h]++;
    } else {
      con_puts("held hart ");
      con_hex(h);
      con_puts(": restart\n");
      rc = rst_restart(&s, h, RST_MODE_PLAIN);
      if (rc != 0) return rc;
    }
    starts[h]++;
    n++;
    if (ctq_rd(IDSCP_CTQ_STATUS_OFFSET) & (1u << (IDSCP_CTQ_STATUS_HELD_SHIFT + h))) {
      return HELD_ERR_LEFT;
    }
  }
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_held: all harts match\n");
  return 0;
}
