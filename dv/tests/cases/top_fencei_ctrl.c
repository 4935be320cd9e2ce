/* top_fencei, control-core part (top_fencei.h): releases hart 0, serves the rounds in which it
 * rewrites the code buffer over its uncached AXI4 path (read back until the new words are
 * there, so that the memory holds them) and invalidates the instruction cache through
 * ICACHE_CTRL.INV, waiting for BUSY to fall (register description, ICACHE_CTRL), then checks
 * the value every round returned. Expected: FI_VALUE(r) in every round, the value of the code
 * written for that round (the RISC-V unprivileged specification, "Zifencei": after FENCE.I a
 * hart's fetches see its own earlier stores; ICACHE_CTRL.INV invalidates every line, so the
 * next fetch of the buffer refills it from memory).
 */
#include "top_ctrl_lib.h"
#include "top_fencei.h"

#define SPIN_AFTER_INV 64u

static void spin(uint32_t n) {
  for (volatile uint32_t i = 0; i < n; i++) {
  }
}

static int wait_word(uint32_t addr, uint32_t value) {
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (top_rd32(addr) == value) return 0;
  }
  con_puts("no ");
  con_hex(value);
  con_puts(" at ");
  con_hex(addr);
  con_putc('\n');
  return TOP_ERR_TIMEOUT;
}

static int rewrite_and_invalidate(uint32_t buf, uint32_t r) {
  uint32_t i;
  top_wr32(buf, FI_ADDI_A0(FI_VALUE(r)));
  top_wr32(buf + 4u, FI_RET);
  for (i = 0; i < 1000u; i++) {
    if (top_rd32(buf) == FI_ADDI_A0(FI_VALUE(r)) && top_rd32(buf + 4u) == FI_RET) break;
  }
  if (i == 1000u) return FI_ERR_WRITE;
  sysctrl_wr(IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET, IDSCP_SYSCTRL_ICACHE_CTRL_INV_MASK);
  for (i = 0; i < 10000u; i++) {
    if ((sysctrl_rd(IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET) & IDSCP_SYSCTRL_ICACHE_CTRL_BUSY_MASK) == 0) {
      break;
    }
  }
  if (i == 10000u) return FI_ERR_INV;
  /* The hart's fetch of the buffer after its poll cannot be older than this delay. */
  spin(SPIN_AFTER_INV);
  return 0;
}

int main(void) {
  struct top_sys s;
  uint32_t       buf;
  uint32_t       result;
  int            rc;
  con_puts("top_fencei: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  for (uint32_t w = 0; w < 0x40u; w += 4u) top_wr32(s.mbox + FI_OFF + w, 0);
  rc = top_start(&s, 1, 0);
  if (rc != 0) return rc;
  for (uint32_t r = FI_FENCEI_ROUNDS; r < FI_ROUNDS; r++) {
    rc = wait_word(FI_REQ(s.mbox), r + 1u);
    if (rc != 0) return rc;
    buf = top_rd32(FI_BUF(s.mbox));
    rc = rewrite_and_invalidate(buf, r);
    if (rc != 0) return rc;
    top_wr32(FI_ACK(s.mbox), r + 1u);
  }
  rc = top_wait(&s, 0, &result);
  if (rc != 0) return rc;
  for (uint32_t r = 0; r < FI_ROUNDS; r++) {
    uint32_t got = top_rd32(FI_GOT(s.mbox, r));
    con_puts("round ");
    con_hex(r);
    con_puts(" returned ");
    con_hex(got);
    con_putc('\n');
    if (got != FI_VALUE(r)) return FI_ERR_VALUE;
  }
  if (result != FI_ROUNDS) return TOP_ERR_RESULT;
  con_puts("top_fencei: pass\n");
  return 0;
}
