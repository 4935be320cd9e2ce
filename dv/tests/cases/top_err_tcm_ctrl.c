/* top_err_tcm, control-core part: error injection into the ITCM and both DTCM banks through
 * the error management unit's INJ_CTRL registers 0 to 2, single and double errors, each
 * written, then read by the control core. Checked for each: the data (corrected, or a load
 * access fault with mtval the address for a double error), the record (source, severity,
 * word byte address, syndrome, requester), the group's correctable counter, that a second
 * read is clean with no new record (the single error was written back), and INJ_CTRL.ARM
 * cleared by the injection. Then the injection registers of the register files of harts past
 * the configuration answer err and read zero. The bank-0 double error is also the measured
 * access of the top_err_ue6 benchmark (ERR_BENCH).
 * Syndromes: an inverted check bit k gives 1 << k; a data bit gives an odd-weight column
 * (three bits set in the (39,32) code); two check bits give the XOR of their unit vectors.
 */
#include "top_err_lib.h"

static uint32_t popcount(uint32_t v) {
  uint32_t n = 0;
  for (; v != 0; v >>= 1) n += v & 1u;
  return n;
}

/* Single error: inject, write, read corrected, check the record, read again clean. */
static int single(uint32_t inj, uint32_t addr, uint32_t bit, uint32_t syn, uint32_t src,
                  uint32_t group, uint32_t data) {
  int      rc;
  int      b;
  uint32_t v;
  emu_reset_state(err_nbanks);
  rc = emu_inject(inj, bit, ANY);
  if (rc != 0) return rc;
  err_sw(addr, data);
  rc = emu_inj_done(inj);
  if (rc != 0) return rc;
  v = err_lw(addr);
  if (v != data) {
    err_fail("corrected read", v, data);
    return ERR_RC_DATA;
  }
  b = emu_find(src, 100);
  /* The record holds the byte address of the word: 64-bit ITCM words, 32-bit DTCM words. */
  rc = emu_check(b, src, SEV_CORR, 0, addr & ((src == SRC_ITCM) ? ~7u : ~3u), syn, KIND_CTRL, 0);
  if (rc != 0) return rc;
  if (syn == ANY) {
    /* A data bit: an odd-weight column of three bits ((39,32) code) or three or five bits
     * ((72,64) code). */
    v = emu_rd(IDSCP_EMU_REC_SYNDROME_OFFSET((uint32_t)b));
    if ((popcount(v) & 1u) == 0 || popcount(v) < 3) {
      err_fail("data-bit syndrome weight", popcount(v), 3);
      return ERR_RC_REC;
    }
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  rc = emu_check_count(group, 1);
  if (rc != 0) return rc;
  v = err_lw(addr);
  if (v != data) {
    err_fail("second read", v, data);
    return ERR_RC_DATA;
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  rc = emu_check_count(group, 1);
  if (rc != 0) return rc;
  return err_trap_count == 0 ? 0 : ERR_RC_TRAP;
}

/* Double error: inject two check bits, write, the read faults; the record is uncorrectable
 * and counts nowhere. With repair set, a full-word write then clears the word. */
static int dbl(uint32_t inj, uint32_t addr, uint32_t bit_a, uint32_t bit_b, uint32_t src,
               uint32_t group, uint32_t data, int repair, int bench) {
  int      rc;
  int      b;
  uint32_t v;
  emu_reset_state(err_nbanks);
  rc = emu_inject(inj, bit_a, bit_b);
  if (rc != 0) return rc;
  err_sw(addr, data);
  rc = emu_inj_done(inj);
  if (rc != 0) return rc;
  if (bench) top_wr32(ERR_BENCH, addr);
  err_trap_count = 0;
  (void)err_lw(addr);
  if (err_trap_count != 1 || err_trap_cause != 5u || err_trap_tval != addr) {
    err_fail("trap count", err_trap_count, 1);
    err_fail("mcause", err_trap_cause, 5);
    err_fail("mtval", err_trap_tval, addr);
    return ERR_RC_TRAP;
  }
  err_trap_count = 0;
  b = emu_find(src, 100);
  rc = emu_check(b, src, SEV_UNCORR, 0, addr, (1u << (bit_a & 7u)) ^ (1u << (bit_b & 7u)),
                 KIND_CTRL, 0);
  if (rc != 0) return rc;
  v = emu_rd(IDSCP_EMU_STATUS_OFFSET);
  if ((v & IDSCP_EMU_STATUS_UNCORR_MASK) == 0) {
    err_fail("STATUS", v, IDSCP_EMU_STATUS_UNCORR_MASK);
    return ERR_RC_REC;
  }
  v = emu_rd(IDSCP_EMU_IRQ_STATUS_OFFSET);
  if ((v & IDSCP_EMU_IRQ_STATUS_UNCORR_MASK) == 0) {
    err_fail("IRQ_STATUS", v, IDSCP_EMU_IRQ_STATUS_UNCORR_MASK);
    return ERR_RC_REC;
  }
  rc = emu_check_n(ANY, 1);
  if (rc != 0) return rc;
  rc = emu_check_count(group, 0);
  if (rc != 0) return rc;
  if (repair) {
    err_sw(addr, ~data);
    v = err_lw(addr);
    if (v != ~data || err_trap_count != 0) {
      err_fail("repaired word", v, ~data);
      return ERR_RC_DATA;
    }
    rc = emu_check_n(ANY, 1);
    if (rc != 0) return rc;
  }
  return 0;
}

int main(void) {
  struct top_sys s;
  uint32_t       t;
  uint32_t       itcm;
  uint32_t       v;
  int            rc;
  err_trap_install();
  con_puts("top_err_tcm: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  t = s.mbox + 0x200u;            /* public DTCM: t, t + 8 in bank 0; t + 4, t + 12 in bank 1 */
  itcm = s.itcm_bytes - 0x40u;    /* ITCM words past the image */

  con_puts("DTCM bank 0 single, check bit 2\n");
  rc = single(INJ_DTCM0, t, 32u + 2u, 1u << 2, SRC_DTCM, 1, 0x12345678u);
  if (rc != 0) return rc;
  con_puts("DTCM bank 1 single, check bit 6\n");
  rc = single(INJ_DTCM1, t + 4u, 32u + 6u, 1u << 6, SRC_DTCM, 1, 0x9ABCDEF0u);
  if (rc != 0) return rc;
  con_puts("DTCM bank 1 single, data bit 7\n");
  rc = single(INJ_DTCM1, t + 4u, 7u, ANY, SRC_DTCM, 1, 0x0F0F0F0Fu);
  if (rc != 0) return rc;
  con_puts("DTCM bank 0 single, data bit 30\n");
  rc = single(INJ_DTCM0, t, 30u, ANY, SRC_DTCM, 1, 0xCAFEF00Du);
  if (rc != 0) return rc;
  con_puts("ITCM single, check bit 5\n");
  rc = single(INJ_ITCM, itcm, 64u + 5u, 1u << 5, SRC_ITCM, 0, 0x31415926u);
  if (rc != 0) return rc;
  con_puts("ITCM single, data bit 40 (upper half)\n");
  rc = single(INJ_ITCM, itcm + 0x8u + 4u, 40u, ANY, SRC_ITCM, 0, 0x27182818u);
  if (rc != 0) return rc;

  con_puts("DTCM bank 0 double, check bits 0 and 3 (measured)\n");
  rc = dbl(INJ_DTCM0, t + 8u, 32u + 0u, 32u + 3u, SRC_DTCM, 1, 0x55AA55AAu, 1, 1);
  if (rc != 0) return rc;
  con_puts("DTCM bank 1 double, check bits 1 and 5\n");
  rc = dbl(INJ_DTCM1, t + 12u, 32u + 1u, 32u + 5u, SRC_DTCM, 1, 0xA5A5A5A5u, 1, 0);
  if (rc != 0) return rc;
  con_puts("ITCM double, check bits 0 and 7\n");
  rc = dbl(INJ_ITCM, itcm + 0x10u, 64u + 0u, 64u + 7u, SRC_ITCM, 0, 0x600DF00Du, 0, 0);
  if (rc != 0) return rc;

  /* Register-file injection registers of harts past the configuration: err, read zero. */
  emu_reset_state(err_nbanks);
  for (uint32_t h = s.nharts; h < 4; h++) {
    err_trap_count = 0;
    top_wr32(EMU(IDSCP_EMU_INJ_CTRL_OFFSET(INJ_RF0 + h)), 0x00007F01u);
    if (err_trap_count != 1 || err_trap_cause != 7u) {
      err_fail("absent INJ_CTRL write trap", err_trap_count, 1);
      err_fail("mcause", err_trap_cause, 7);
      return ERR_RC_TRAP;
    }
    v = emu_rd(IDSCP_EMU_INJ_CTRL_OFFSET(INJ_RF0 + h));
    if (v != 0 || err_trap_count != 1) {
      err_fail("absent INJ_CTRL", v, 0);
      return ERR_RC_INJ;
    }
  }
  err_trap_count = 0;
  con_puts("top_err_tcm: all checks passed\n");
  return 0;
}
