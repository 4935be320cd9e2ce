/* top_seu, control-core part: the CRC32 run of the SEU campaign, with watchdog recovery of the
 * compute harts (watchdog page, "Recovery"; hart run controller page, "Restart with a
 * context"). Every compute hart runs SEU_PASSES passes of the table-driven CRC32 over its own
 * buffer with a heartbeat every RST_CHUNK bytes (top_seu_cmp.c); while they run, the control
 * core computes the bitwise CRC32 of the buffer of hart 3's pattern itself, kicking the
 * watchdog every 64 bytes. The background scrubber of the TCMs is on, so that an upset of any
 * TCM word is read and logged within one sweep. The control core then kicks the watchdog and
 * polls its STATUS until every hart has reported: a hart whose heartbeat counter expired
 * (STATUS.HART_TIMEOUT) is restarted through the hart run controller with a known-good context
 * from the context transfer queue, its timeout flag is cleared, and it redoes its work; a hart
 * that has reported leaves the watchdog's HART_EN. The number of restarts is stored to the
 * testbench report word (SEU_REPORT) before the end. Every result is checked against the value
 * computed at build time by Python's zlib (top_expected.py): the program ends through tohost
 * with 0 when all match, TOP_ERR_CRC for a wrong control-core CRC32, TOP_ERR_RESULT for a wrong
 * hart result, RST_ERR_* when a restart went wrong, TOP_ERR_TIMEOUT when a hart never reported.
 */
#include "top_rst_lib.h"

#define SEU_CTRL_PATTERN   3u
#define SEU_PASSES         2u
/* Watchdog timeout in aon cycles: 6,000 per hart (48,000 core cycles with two harts), longer
 * than a hart's longest gap between two heartbeats (the table build), which grows with the
 * number of harts sharing the pipeline. */
#define SEU_WDT_TIMEOUT_PER_HART 6000u
#define SEU_WDT_KICK_KEY   0x4B49434Bu
#define SEU_SCRUB_INTERVAL 8u      /* a bringup-min bank sweep in 4,096 cycles */
#define SEU_REPORT         0x40000050u  /* testbench: number of hart restarts */
#define SEU_LOOP_LIMIT     400000u

static const uint32_t expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

static uint32_t wdt_rd(uint32_t off) {
  return top_rd32(IDSCP_WDT_BASE + off);
}

static void wdt_wr(uint32_t off, uint32_t v) {
  top_wr32(IDSCP_WDT_BASE + off, v);
}

static void wdt_kick(void) {
  wdt_wr(IDSCP_WDT_KICK_OFFSET, SEU_WDT_KICK_KEY);
}

static void wdt_monitor(uint32_t mask) {
  wdt_wr(IDSCP_WDT_CTRL_OFFSET, IDSCP_WDT_CTRL_EN_MASK | IDSCP_WDT_CTRL_RST_EN_MASK |
                                    (mask << IDSCP_WDT_CTRL_HART_EN_SHIFT));
}

/* Bitwise reflected CRC32 (polynomial 0xEDB88320) of the pattern of top_common.h, with a
 * watchdog kick every 64 bytes. */
static uint32_t ctrl_crc32(uint32_t pattern, uint32_t len) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint32_t i = 0; i < len; i++) {
    crc ^= (i * 7u + 3u + pattern) & 0xFFu;
    for (uint32_t b = 0; b < 8u; b++) {
      crc = (crc >> 1) ^ (0xEDB88320u & (0u - (crc & 1u)));
    }
    if ((i & 63u) == 63u) wdt_kick();
  }
  return ~crc;
}

static int reported(const struct top_sys *s, const uint32_t *starts, uint32_t h) {
  return rst_starts(s, h) == starts[h] && rst_mbox(s, h)->done == TOP_DONE(h);
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       restarts = 0;
  uint32_t       mask;
  uint32_t       crc;
  uint32_t       i;
  int            rc;
  con_puts("top_seu: control core running\n");
  rc = rst_setup(&s, SEU_PASSES, RST_NO_HANG, 1, RST_NO_HANG, 0, 0);
  if (rc != 0) return rc;
  sysctrl_wr(IDSCP_SYSCTRL_SCRUB_CTRL_OFFSET,
             IDSCP_SYSCTRL_SCRUB_CTRL_EN_MASK |
                 (SEU_SCRUB_INTERVAL << IDSCP_SYSCTRL_SCRUB_CTRL_INTERVAL_SHIFT));
  mask = (1u << s.nharts) - 1u;
  wdt_wr(IDSCP_WDT_TIMEOUT_OFFSET, SEU_WDT_TIMEOUT_PER_HART * s.nharts);
  wdt_wr(IDSCP_WDT_SECOND_STAGE_OFFSET, SEU_WDT_TIMEOUT_PER_HART * s.nharts);
  wdt_monitor(mask);
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  crc = ctrl_crc32(SEU_CTRL_PATTERN, TOP_CRC_LEN);
  con_puts("control core crc32 ");
  con_hex(crc);
  con_putc('\n');
  for (i = 0; i < SEU_LOOP_LIMIT && mask != 0u; i++) {
    uint32_t timed_out;
    uint32_t fin = 0;
    wdt_kick();
    for (uint32_t h = 0; h < s.nharts; h++) {
      if ((mask & (1u << h)) && reported(&s, starts, h)) fin |= 1u << h;
    }
    if (fin != 0u) {
      mask &= ~fin;
      wdt_monitor(mask);
    }
    timed_out = (wdt_rd(IDSCP_WDT_STATUS_OFFSET) & IDSCP_WDT_STATUS_HART_TIMEOUT_MASK) &
                (mask << IDSCP_WDT_STATUS_HART_TIMEOUT_SHIFT);
    for (uint32_t h = 0; h < s.nharts; h++) {
      if ((timed_out & (1u << (IDSCP_WDT_STATUS_HART_TIMEOUT_SHIFT + h))) == 0u) continue;
      con_puts("watchdog timeout of hart ");
      con_hex(h);
      con_puts(": restart with a context\n");
      rc = rst_restart(&s, h, RST_MODE_CTX);
      if (rc != 0) return rc;
      starts[h]++;
      ctx[h]++;
      restarts++;
      wdt_wr(IDSCP_WDT_STATUS_OFFSET, 1u << (IDSCP_WDT_STATUS_HART_TIMEOUT_SHIFT + h));
    }
  }
  wdt_kick();
  top_wr32(SEU_REPORT, restarts);
  if (mask != 0u) {
    con_puts("harts not reported ");
    con_hex(mask);
    con_putc('\n');
    return TOP_ERR_TIMEOUT;
  }
  rc = rst_check_all(&s, starts, ctx);
  if (crc != expected[SEU_CTRL_PATTERN]) return TOP_ERR_CRC;
  if (rc != 0) return rc;
  con_puts("top_seu: all results match, restarts ");
  con_hex(restarts);
  con_putc('\n');
  return 0;
}
