/* top_err_cache, control-core part: injection into the instruction-cache tags and data
 * (INJ_CTRL[3], [4]) and the data-cache tags and data (INJ_CTRL[5], [6], single and double).
 * One round each: both caches invalidated through system control, the injection armed,
 * compute hart 0 released (its first instruction fill is the line at TOP_CMP_ENTRY; its first
 * data refill is the line ERR_DC_LINE, which the control core wrote beforehand), the report
 * awaited, hart 0 put back into reset. Checked (error management unit page, injection table;
 * instruction cache page, "Errors" and "Error injection"; load-store unit page, "ECC" and
 * "Error injection"):
 * - I-cache data bit 0 (the first refill beat, data bit 0: the lower 32-bit half) and tag bit 0
 *   (the line fill's tag validation): the line is invalidated and refetched, the CRC32 is
 *   right, one correctable record ErrSrcIcacheData / ErrSrcIcacheTag with the line address
 *   TOP_CMP_ENTRY, requester {SrcHart, 0}, syndrome: data half mask 01 (bit 4 the way), tag a
 *   one-way mask; counted in group 2;
 * - D-cache data, single (check bit 3: syndrome 0x08) and double (check bits 1 and 4: syndrome
 *   0x12) in word 0 of the refilled line: the line is clean (write-through), so both are
 *   invalidated, refetched and reported correctable; every word reads right, no trap; one
 *   ErrSrcDcacheData record with address ERR_DC_LINE; group 3;
 * - D-cache tag bit 0: the way misses and is refetched, every word right, one correctable
 *   ErrSrcDcacheTag record with an address in the line, a one-way mask; group 3.
 */
#include "top_err_lib.h"
#include "top_expected.h"

#define INJ_IC_TAG  3u
#define INJ_IC_DATA 4u
#define INJ_DC_TAG  5u
#define INJ_DC_DATA 6u
#define SRC_IC_TAG  2u
#define SRC_IC_DATA 3u
#define SRC_DC_TAG  4u

static int inv_caches(void) {
  sysctrl_wr(IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET, IDSCP_SYSCTRL_ICACHE_CTRL_INV_MASK);
  sysctrl_wr(IDSCP_SYSCTRL_DCACHE_CTRL_OFFSET, IDSCP_SYSCTRL_DCACHE_CTRL_INV_MASK);
  for (uint32_t i = 0; i < 10000u; i++) {
    if ((sysctrl_rd(IDSCP_SYSCTRL_ICACHE_CTRL_OFFSET) & IDSCP_SYSCTRL_ICACHE_CTRL_BUSY_MASK) == 0 &&
        (sysctrl_rd(IDSCP_SYSCTRL_DCACHE_CTRL_OFFSET) & IDSCP_SYSCTRL_DCACHE_CTRL_BUSY_MASK) == 0) {
      return 0;
    }
  }
  return ERR_RC_TIMEOUT;
}

static int round_for(const struct top_sys *s, const char *name, uint32_t inj, uint32_t a,
                     uint32_t b, uint32_t src, uint32_t sev, uint32_t group) {
  struct top_mbox *mb = (struct top_mbox *)s->mbox;
  struct err_res  *res = (struct err_res *)(s->mbox + ERR_RES_OFF);
  uint32_t         crc;
  uint32_t         v;
  uint32_t         addr;
  int              rc;
  int              bank;
  con_puts(name);
  con_putc('\n');
  rc = inv_caches();
  if (rc != 0) return rc;
  mb[0].done = 0;
  res[0].traps = 0xFFFFFFFFu;
  emu_reset_state(err_nbanks);
  rc = emu_inject(inj, a, b);
  if (rc != 0) return rc;
  rc = top_release(0, TOP_CMP_ENTRY);
  if (rc != 0) return rc;
  rc = top_wait(s, 0, &crc);
  if (rc != 0) return rc;
  if (crc != TOP_CRC_EXPECTED_0) {
    err_fail("crc32", crc, TOP_CRC_EXPECTED_0);
    return TOP_ERR_RESULT;
  }
  if (res[0].value != 0) {
    err_fail("words of the line read wrong (mask)", res[0].value, 0);
    return ERR_RC_DATA;
  }
  rc = emu_inj_done(inj);
  if (rc != 0) return rc;
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  bank = emu_find(src, 10);
  rc = emu_check(bank, src, sev, 0, ANY, ANY, KIND_HART, 0);
  if (rc != 0) return rc;
  addr = emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET((uint32_t)bank));
  v = emu_rd(IDSCP_EMU_REC_SYNDROME_OFFSET((uint32_t)bank));
  if (src == SRC_IC_TAG || src == SRC_IC_DATA) {
    uint32_t defined = (src == SRC_IC_TAG) ? 0x03u : 0x13u;
    if (addr != TOP_CMP_ENTRY) {
      err_fail("REC_ADDR_LO (line address)", addr, TOP_CMP_ENTRY);
      return ERR_RC_REC;
    }
    if ((src == SRC_IC_TAG && v != 1u && v != 2u) ||
        (src == SRC_IC_DATA && (v & 3u) != 1u) || (v & ~defined) != 0) {
      err_fail("REC_SYNDROME (defined bits)", v, defined);
      return ERR_RC_REC;
    }
  } else {
    if ((src == SRC_DC_TAG) ? ((addr & ~0x1Fu) != ERR_DC_LINE) : (addr != ERR_DC_LINE)) {
      err_fail("REC_ADDR_LO (in the line)", addr, ERR_DC_LINE);
      return ERR_RC_REC;
    }
    if (src == SRC_DC_TAG) {
      if (v != 1u && v != 2u) {
        err_fail("REC_SYNDROME (way mask)", v, 1);
        return ERR_RC_REC;
      }
    } else {
      uint32_t syn = (1u << (a - 32u)) ^ ((b == ANY) ? 0u : (1u << (b - 32u)));
      if (v != syn) {
        err_fail("REC_SYNDROME", v, syn);
        return ERR_RC_REC;
      }
    }
  }
  if (sev == SEV_UNCORR) {
    if (res[0].traps != 1 || res[0].mcause != 5u || res[0].mtval != addr) {
      err_fail("hart 0 traps", res[0].traps, 1);
      err_fail("mcause", res[0].mcause, 5);
      err_fail("mtval", res[0].mtval, addr);
      return ERR_RC_TRAP;
    }
    rc = emu_check_count(group, 0);
  } else {
    if (res[0].traps != 0) {
      err_fail("hart 0 traps", res[0].traps, 0);
      return ERR_RC_TRAP;
    }
    rc = emu_check_count(group, 1);
  }
  if (rc != 0) return rc;
  top_wr32(IDSCP_HRC_BASE + IDSCP_HRC_HART_CTRL_OFFSET(0), IDSCP_HRC_HART_CTRL_RST_MASK);
  for (uint32_t i = 0; i < 1000u; i++) {
    v = top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_STATUS_OFFSET(0));
    if ((v & IDSCP_HRC_HART_STATUS_RUNNING_MASK) == 0) return 0;
  }
  err_fail("HART_STATUS after reset", v, 0);
  return ERR_RC_TIMEOUT;
}

int main(void) {
  struct top_sys s;
  int            rc;
  err_trap_install();
  con_puts("top_err_cache: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, 1, TOP_CRC_LEN);
  if (rc != 0) return rc;
  for (uint32_t i = 0; i < 8; i++) top_wr32(ERR_DC_LINE + 4u * i, ERR_DC_WORD(i));
  rc = round_for(&s, "I-cache data, bit 0", INJ_IC_DATA, 0, ANY, SRC_IC_DATA, SEV_CORR, 2);
  if (rc != 0) return rc;
  rc = round_for(&s, "I-cache tag, bit 0", INJ_IC_TAG, 0, ANY, SRC_IC_TAG, SEV_CORR, 2);
  if (rc != 0) return rc;
  rc = round_for(&s, "D-cache data single, check bit 3", INJ_DC_DATA, 35, ANY, SRC_DC_DATA,
                 SEV_CORR, 3);
  if (rc != 0) return rc;
  rc = round_for(&s, "D-cache data double, check bits 1 and 4", INJ_DC_DATA, 33, 36, SRC_DC_DATA,
                 SEV_CORR, 3);
  if (rc != 0) return rc;
  rc = round_for(&s, "D-cache tag, bit 0", INJ_DC_TAG, 0, ANY, SRC_DC_TAG, SEV_CORR, 3);
  if (rc != 0) return rc;
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_cache: all checks passed\n");
  return 0;
}
