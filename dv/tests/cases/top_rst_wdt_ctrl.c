/* top_rst_wdt, control-core part: watchdog recovery (watchdog page, "Recovery"). Every hart
 * runs CRC32 passes with a heartbeat every RST_CHUNK bytes; hart 1 stops its heartbeat after
 * its first pass and spins. The control core enables the system stage with the reset request
 * and every hart's counter, and kicks the watchdog in its main loop; a hart that has finished
 * its work (and so stops its heartbeat) is taken out of HART_EN. The hart's timeout
 * raises the firmware-first interrupt (cause 16): the handler reads the watchdog STATUS,
 * records the timed-out harts, clears the error management unit's interrupt status and masks
 * the cause. The main loop then restarts each recorded hart through the hart run controller
 * with a context from the context transfer queue, clears its STATUS.HART_TIMEOUT (re-arm) and
 * unmasks the cause. At the end every hart's CRC32 must match the zlib value, hart 1 must
 * have been recovered exactly once from a context, STATUS must show no timeout and no first
 * stage expiry (the testbench checks that sys_reset_req_o never rose).
 */
#include "top_rst_lib.h"

#define WDT_TIMEOUT   20000u  /* aon cycles (80,000 core cycles) */
#define WDT_KICK_KEY  0x4B49434Bu
#define HANG_HART     1u

static volatile uint32_t wdt_pending;
static volatile uint32_t wdt_irqs;

static uint32_t wdt_rd(uint32_t off) {
  return top_rd32(IDSCP_WDT_BASE + off);
}

static void wdt_wr(uint32_t off, uint32_t v) {
  top_wr32(IDSCP_WDT_BASE + off, v);
}

static void __attribute__((interrupt("machine"), aligned(4))) ferr_handler(void) {
  uint32_t cause;
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  if (cause != 0x80000010u) {
    top_wr32(0x00100000u, ((0x600u + (cause & 0xFFu)) << 1) | 1u);
    for (;;) {
    }
  }
  wdt_irqs = wdt_irqs + 1u;
  wdt_pending = wdt_pending |
                (wdt_rd(IDSCP_WDT_STATUS_OFFSET) & IDSCP_WDT_STATUS_HART_TIMEOUT_MASK);
  top_wr32(IDSCP_EMU_BASE + IDSCP_EMU_IRQ_STATUS_OFFSET, 0xFFFFFFFFu);
  __asm__ volatile("csrc mie, %0" : : "r"(1u << 16));
}

static int all_done(const struct top_sys *s, const uint32_t *starts) {
  for (uint32_t h = 0; h < s->nharts; h++) {
    if (rst_starts(s, h) != starts[h] || rst_mbox(s, h)->done != TOP_DONE(h)) return 0;
  }
  return 1;
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       mask;
  uint32_t       st;
  uint32_t       i;
  int            rc;
  con_puts("top_rst_wdt: control core running\n");
  rc = rst_setup(&s, 3, HANG_HART, 1, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  mask = (1u << s.nharts) - 1u;
  wdt_wr(IDSCP_WDT_TIMEOUT_OFFSET, WDT_TIMEOUT);
  wdt_wr(IDSCP_WDT_SECOND_STAGE_OFFSET, WDT_TIMEOUT);
  wdt_wr(IDSCP_WDT_CTRL_OFFSET, IDSCP_WDT_CTRL_EN_MASK | IDSCP_WDT_CTRL_RST_EN_MASK |
                                    (mask << IDSCP_WDT_CTRL_HART_EN_SHIFT));
  __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)ferr_handler));
  __asm__ volatile("csrs mie, %0" : : "r"(1u << 16));
  __asm__ volatile("csrsi mstatus, 8");
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (i = 0; i < 200000u && !all_done(&s, starts); i++) {
    uint32_t pend;
    uint32_t fin = 0;
    wdt_wr(IDSCP_WDT_KICK_OFFSET, WDT_KICK_KEY);
    /* A hart that has finished stops its heartbeat: it is no longer monitored. */
    for (uint32_t h = 0; h < s.nharts; h++) {
      if ((mask & (1u << h)) && rst_starts(&s, h) == starts[h] &&
          rst_mbox(&s, h)->done == TOP_DONE(h)) {
        fin |= 1u << h;
      }
    }
    if (fin != 0u) {
      mask &= ~fin;
      wdt_wr(IDSCP_WDT_CTRL_OFFSET, IDSCP_WDT_CTRL_EN_MASK | IDSCP_WDT_CTRL_RST_EN_MASK |
                                        (mask << IDSCP_WDT_CTRL_HART_EN_SHIFT));
    }
    pend = wdt_pending;
    if (pend == 0u) continue;
    for (uint32_t h = 0; h < s.nharts; h++) {
      if ((pend & (1u << h)) == 0u) continue;
      con_puts("watchdog timeout of hart ");
      con_hex(h);
      con_puts(": restart with a context\n");
      rc = rst_restart(&s, h, RST_MODE_CTX);
      if (rc != 0) return rc;
      starts[h]++;
      ctx[h]++;
      wdt_wr(IDSCP_WDT_STATUS_OFFSET, 1u << h);
    }
    __asm__ volatile("csrci mstatus, 8");
    wdt_pending = wdt_pending & ~pend;
    __asm__ volatile("csrsi mstatus, 8");
    top_wr32(IDSCP_EMU_BASE + IDSCP_EMU_IRQ_STATUS_OFFSET, 0xFFFFFFFFu);
    __asm__ volatile("csrs mie, %0" : : "r"(1u << 16));
  }
  wdt_wr(IDSCP_WDT_KICK_OFFSET, WDT_KICK_KEY);
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  st = wdt_rd(IDSCP_WDT_STATUS_OFFSET);
  con_puts("watchdog status ");
  con_hex(st);
  con_puts(" interrupts ");
  con_hex(wdt_irqs);
  con_putc('\n');
  if ((st & (IDSCP_WDT_STATUS_HART_TIMEOUT_MASK | IDSCP_WDT_STATUS_STAGE1_MASK)) != 0u ||
      ctx[HANG_HART] != 1u || wdt_irqs == 0u) {
    return RST_ERR_WDT;
  }
  con_puts("top_rst_wdt: hart recovered, all harts match\n");
  return 0;
}
