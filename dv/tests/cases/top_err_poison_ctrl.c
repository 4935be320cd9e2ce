/* top_err_poison, control-core part: RUSER poison on an AXI4 read beat (the testbench's
 * ERR_POISON device) for a data-cache refill of compute hart 0. Checked (architecture
 * specification, "Error handling"; load-store unit page, "Miss handling"; compute pipeline
 * page, exceptions; AXI4 manager page, err_o): hart 0's load takes a precise load access
 * fault (mcause 5, mtval the address) and its reload returns the memory's data; every hart,
 * hart 0 included, computes its CRC32 correctly (the other harts take no trap); exactly one
 * record is logged: ErrSrcBusRead, uncorrectable, the SoC address within the refilled line,
 * requester SrcCache (a data-cache refill).
 */
#include "top_err_lib.h"
#include "top_expected.h"

static const uint32_t expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

int main(void) {
  struct top_sys  s;
  struct err_res *res;
  uint32_t        crc;
  uint32_t        v;
  int             rc;
  int             bank;
  err_trap_install();
  con_puts("top_err_poison: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, s.nharts, TOP_CRC_LEN);
  if (rc != 0) return rc;
  res = (struct err_res *)(s.mbox + ERR_RES_OFF);
  for (uint32_t h = 0; h < 4; h++) {
    res[h].traps = 0xFFFFFFFFu;
    res[h].value = 0;
  }
  top_wr32(ERR_POISON_WORD, ERR_POISON_DATA);
  if ((v = top_rd32(ERR_POISON_WORD)) != ERR_POISON_DATA) {
    err_fail("memory word", v, ERR_POISON_DATA);
    return ERR_RC_DATA;
  }
  emu_reset_state(err_nbanks);
  top_wr32(ERR_POISON, ERR_POISON_WORD);
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_release(h, TOP_CMP_ENTRY);
    if (rc != 0) return rc;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
    if (crc != expected[h]) {
      con_puts("hart ");
      con_hex(h);
      err_fail(" crc32", crc, expected[h]);
      return TOP_ERR_RESULT;
    }
    if (h == 0) {
      if (res[0].traps != 1 || res[0].mcause != 5u || res[0].mtval != ERR_POISON_WORD) {
        err_fail("hart 0 traps", res[0].traps, 1);
        err_fail("mcause", res[0].mcause, 5);
        err_fail("mtval", res[0].mtval, ERR_POISON_WORD);
        return ERR_RC_TRAP;
      }
      if (res[0].value != ERR_POISON_DATA) {
        err_fail("hart 0 reload", res[0].value, ERR_POISON_DATA);
        return ERR_RC_DATA;
      }
    } else if (res[h].traps != 0) {
      con_puts("hart ");
      con_hex(h);
      err_fail(" traps", res[h].traps, 0);
      return ERR_RC_TRAP;
    }
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  bank = emu_find(SRC_BUSRD, 10);
  rc = emu_check(bank, SRC_BUSRD, SEV_UNCORR, 0x10u, ANY, ANY, KIND_CACHE, ANY);
  if (rc != 0) return rc;
  v = emu_rd(IDSCP_EMU_REC_ADDR_LO_OFFSET((uint32_t)bank));
  if ((v & ~0x1Fu) != (ERR_POISON_WORD & ~0x1Fu)) {
    err_fail("REC_ADDR_LO (SoC address in the line)", v, ERR_POISON_WORD);
    return ERR_RC_REC;
  }
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_poison: all checks passed\n");
  return 0;
}
