/* top_err_rf, control-core part: register-file parity of every compute hart, through
 * INJ_CTRL[7 + h] (parity bit, index 32). Every hart is released and waits in a loop whose
 * only register write is the load of t1 (x6), read by the check branch out of reach of
 * forwarding (top_err_rf_cmp.c; the hart reports the branch's address). Checked (compute
 * pipeline page, "Register files" and "Register-file error injection"; error management unit
 * page): the injection into hart T = the last hart stops it at the check branch
 * (HART_STATUS.HALTED) while the others, released by their go flags, compute their CRC32
 * correctly; then each other hart, waiting again, is injected and stops the same way. Each stop
 * logs exactly one record: ErrSrcRegfile, uncorrectable, address the branch's pc, syndrome
 * {0, hart, register 6}, requester {SrcHart, hart}; no correctable count; ARM cleared. The
 * register-file scrubber may reach t1 between the injected write and the branch's read (compute
 * pipeline page, "Register-file scrubber"): then one more record names it, ErrSrcRegfile,
 * uncorrectable, address zero, the same syndrome, requester {SrcScrub, hart}; no other record.
 */
#include "top_err_lib.h"
#include "top_expected.h"

static const uint32_t expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

static int wait_marker(volatile struct err_res *res, uint32_t h, uint32_t marker) {
  for (uint32_t i = 0; i < TOP_POLL_LIMIT; i++) {
    if (res[h].mcause == marker) return 0;
  }
  con_puts("hart ");
  con_hex(h);
  err_fail(" ready marker", res[h].mcause, marker);
  return ERR_RC_TIMEOUT;
}

/* Injects into hart h's register file and checks that it stops with its record. */
static int stop_hart(volatile struct err_res *res, uint32_t h) {
  uint32_t v = 0;
  uint32_t i;
  uint32_t n;
  int      rc;
  int      bank;
  con_puts("register file of hart ");
  con_hex(h);
  con_putc('\n');
  emu_reset_state(err_nbanks);
  rc = emu_inject(INJ_RF0 + h, 32u, ANY);
  if (rc != 0) return rc;
  for (i = 0; i < 2000u; i++) {
    v = top_rd32(IDSCP_HRC_BASE + IDSCP_HRC_HART_STATUS_OFFSET(h));
    if ((v & IDSCP_HRC_HART_STATUS_HALTED_MASK) != 0) break;
  }
  if (i == 2000u) {
    err_fail("HART_STATUS of the injected hart", v, IDSCP_HRC_HART_STATUS_HALTED_MASK);
    return ERR_RC_TIMEOUT;
  }
  rc = emu_inj_done(INJ_RF0 + h);
  if (rc != 0) return rc;
  bank = emu_find_kind(SRC_RF, KIND_HART, 100);
  rc = emu_check(bank, SRC_RF, SEV_UNCORR, 0, res[h].value, (h << 5) | 6u, KIND_HART, h);
  if (rc != 0) return rc;
  n = 1;
  bank = emu_find_kind(SRC_RF, KIND_SCRUB, 1);
  if (bank >= 0) {
    rc = emu_check(bank, SRC_RF, SEV_UNCORR, 0, 0, (h << 5) | 6u, KIND_SCRUB, h);
    if (rc != 0) return rc;
    n = 2;
  }
  con_puts("records ");
  con_hex(n);
  con_putc('\n');
  rc = emu_check_n(ANY, n);
  if (rc != 0) return rc;
  return emu_check_count(4, 0);
}

int main(void) {
  struct top_sys     s;
  volatile struct err_res *res;
  volatile uint32_t *go;
  uint32_t           last;
  uint32_t           crc;
  int                rc;
  err_trap_install();
  con_puts("top_err_rf: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, s.nharts, TOP_CRC_LEN);
  if (rc != 0) return rc;
  res = (volatile struct err_res *)(s.mbox + ERR_RES_OFF);
  go = (volatile uint32_t *)(s.mbox + ERR_GO_OFF);
  for (uint32_t h = 0; h < 4; h++) {
    res[h].mcause = 0;
    res[h].value = 0;
    go[2 * h] = 0;
    go[2 * h + 1] = 0;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_release(h, TOP_CMP_ENTRY);
    if (rc != 0) return rc;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = wait_marker(res, h, ERR_READY(1));
    if (rc != 0) return rc;
  }
  last = s.nharts - 1u;
  rc = stop_hart(res, last);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < last; h++) go[2 * h] = 1;
  for (uint32_t h = 0; h < last; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
    if (crc != expected[h]) {
      con_puts("hart ");
      con_hex(h);
      err_fail(" crc32", crc, expected[h]);
      return TOP_ERR_RESULT;
    }
    rc = wait_marker(res, h, ERR_READY(2));
    if (rc != 0) return rc;
  }
  for (uint32_t h = 0; h < last; h++) {
    rc = stop_hart(res, h);
    if (rc != 0) return rc;
  }
  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_rf: all checks passed\n");
  return 0;
}
