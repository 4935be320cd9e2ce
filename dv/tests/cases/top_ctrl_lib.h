/* Idaho-SCP whole-complex programs: control-core helpers shared by the top_*_ctrl.c parts
 * (console output, configuration probe, AXI window set-up, argument block, hart release and
 * mailbox polling). Static functions: each control-core part includes this header once.
 */
#ifndef TOP_CTRL_LIB_H
#define TOP_CTRL_LIB_H

#include <stdint.h>
#include "idscp_regs.h"
#include "top_common.h"

#define TOP_POLL_LIMIT 400000u  /* mailbox polls per hart before TOP_ERR_TIMEOUT */

struct top_sys {
  uint32_t config;      /* SYSCTRL_CONFIG as read */
  uint32_t nharts;
  uint32_t itcm_bytes;
  uint32_t dtcm_bytes;
  uint32_t mbox;        /* first DTCM byte outside the private window */
};

static void con_putc(char c) {
  *(volatile uint8_t *)TOP_CONSOLE = (uint8_t)c;
}

static void con_puts(const char *s) {
  while (*s != '\0') con_putc(*s++);
}

static void con_hex(uint32_t v) {
  for (int i = 28; i >= 0; i -= 4) con_putc("0123456789abcdef"[(v >> i) & 0xFu]);
}

static uint32_t sysctrl_rd(uint32_t offset) {
  return top_rd32(IDSCP_SYSCTRL_BASE + offset);
}

static void sysctrl_wr(uint32_t offset, uint32_t value) {
  top_wr32(IDSCP_SYSCTRL_BASE + offset, value);
}

/* Reads the identification and configuration registers and checks that they describe one of
 * the two shipped configurations. */
static int top_probe(struct top_sys *s) {
  uint32_t cfg;
  uint32_t id;
  uint32_t itcm_log2;
  uint32_t dtcm_log2;
  id = sysctrl_rd(IDSCP_SYSCTRL_ID_OFFSET);
  if (id != IDSCP_SYSCTRL_ID_RESET) return TOP_ERR_ID;
  cfg = sysctrl_rd(IDSCP_SYSCTRL_CONFIG_OFFSET);
  s->config = cfg;
  s->nharts = (cfg & IDSCP_SYSCTRL_CONFIG_HARTS_MASK) >> IDSCP_SYSCTRL_CONFIG_HARTS_SHIFT;
  itcm_log2 = (cfg & IDSCP_SYSCTRL_CONFIG_ITCM_LOG2_MASK) >> IDSCP_SYSCTRL_CONFIG_ITCM_LOG2_SHIFT;
  dtcm_log2 = (cfg & IDSCP_SYSCTRL_CONFIG_DTCM_LOG2_MASK) >> IDSCP_SYSCTRL_CONFIG_DTCM_LOG2_SHIFT;
  s->itcm_bytes = 1u << itcm_log2;
  s->dtcm_bytes = 1u << dtcm_log2;
  s->mbox = 0x00100000u + (s->dtcm_bytes >> 2);
  switch ((cfg & IDSCP_SYSCTRL_CONFIG_CONFIG_ID_MASK) >> IDSCP_SYSCTRL_CONFIG_CONFIG_ID_SHIFT) {
    case 0:  /* server-main */
      if (s->nharts != 4 || itcm_log2 != 16 || dtcm_log2 != 17) return TOP_ERR_CONFIG;
      break;
    case 1:  /* bringup-min */
      if (s->nharts != 2 || itcm_log2 != 12 || dtcm_log2 != 12) return TOP_ERR_CONFIG;
      break;
    default:
      return TOP_ERR_CONFIG;
  }
  return 0;
}

/* Maps the memory and device windows away from the identity mapping and reads them back. */
static int top_set_windows(void) {
  sysctrl_wr(IDSCP_SYSCTRL_DEV_WIN_BASE_OFFSET, TOP_DEV_WIN_FIELD);
  sysctrl_wr(IDSCP_SYSCTRL_MEM_WIN_BASE_OFFSET, TOP_MEM_WIN_FIELD);
  if (sysctrl_rd(IDSCP_SYSCTRL_DEV_WIN_BASE_OFFSET) != TOP_DEV_WIN_FIELD) return TOP_ERR_WINDOW;
  if (sysctrl_rd(IDSCP_SYSCTRL_MEM_WIN_BASE_OFFSET) != TOP_MEM_WIN_FIELD) return TOP_ERR_WINDOW;
  return 0;
}

/* Clears the mailboxes of harts 0 to nharts - 1, writes the argument block into the memory
 * window (uncached: each store waits for its write response) and reads it back. */
static int top_write_args(const struct top_sys *s, uint32_t nharts, uint32_t len) {
  volatile struct top_args *a = (volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb = (struct top_mbox *)s->mbox;
  for (uint32_t h = 0; h < nharts; h++) {
    mb[h].done = 0;
    mb[h].result = 0;
  }
  a->mbox = s->mbox;
  a->nharts = nharts;
  a->len = len;
  a->magic = TOP_ARGS_MAGIC;
  if (a->mbox != s->mbox || a->nharts != nharts || a->len != len || a->magic != TOP_ARGS_MAGIC) {
    return TOP_ERR_ARGS;
  }
  return 0;
}

/* Writes hart h's boot pc and releases it: HART_CTRL.RST = 0, FETCH_EN = 1. */
static int top_release(uint32_t h, uint32_t pc) {
  uint32_t base = IDSCP_HRC_BASE;
  if (top_rd32(base + IDSCP_HRC_HART_CTRL_OFFSET(h)) != IDSCP_HRC_HART_CTRL_RESET) {
    return TOP_ERR_HRC;
  }
  top_wr32(base + IDSCP_HRC_HART_BOOT_PC_OFFSET(h), pc);
  if (top_rd32(base + IDSCP_HRC_HART_BOOT_PC_OFFSET(h)) != pc) return TOP_ERR_HRC;
  top_wr32(base + IDSCP_HRC_HART_CTRL_OFFSET(h), IDSCP_HRC_HART_CTRL_FETCH_EN_MASK);
  return 0;
}

/* Polls hart h's mailbox until it reports done; returns its result in *result. */
static int top_wait(const struct top_sys *s, uint32_t h, uint32_t *result) {
  struct top_mbox *mb = (struct top_mbox *)s->mbox;
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (mb[h].done == TOP_DONE(h)) {
      *result = mb[h].result;
      return 0;
    }
  }
  con_puts("hart ");
  con_hex(h);
  con_puts(" did not report\n");
  return TOP_ERR_TIMEOUT;
}

/* Common start of the programs that run compute harts: probe, windows, arguments, release of
 * harts 0 to nharts - 1 at the compute image's entry. */
static int top_start(struct top_sys *s, uint32_t nharts, uint32_t len) {
  int rc;
  rc = top_probe(s);
  if (rc != 0) return rc;
  con_puts("config ");
  con_hex(s->config);
  con_puts(" mailbox ");
  con_hex(s->mbox);
  con_putc('\n');
  if (nharts == 0 || nharts > s->nharts) nharts = s->nharts;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(s, nharts, len);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < nharts; h++) {
    rc = top_release(h, TOP_CMP_ENTRY);
    if (rc != 0) return rc;
  }
  con_puts("released ");
  con_hex(nharts);
  con_puts(" hart(s)\n");
  return 0;
}

#endif
