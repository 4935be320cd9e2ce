/* top_err_subrd, control-core part: reads through the AXI4 subordinate that the subordinate
 * itself answers, and the records it logs. The testbench performs each read (one 32-bit beat,
 * with the AxPROT given) when asked (SUBRD_ADDR, SUBRD_GO; dv/tb/top/tb_top_subrd.svh), checks
 * its response against the one given here, and replies with the response and the read data.
 * Expected (AXI4 subordinate page, "Bursts" and "Firewall" and its rd_err_o event; error
 * management unit page, the subordinate-error row of its error table; register description,
 * SUB_LOCK):
 * - unlocked, a secure unprivileged read of the ITCM answers OKAY with the word, no record;
 * - unlocked, a non-secure read of the ITCM answers SLVERR;
 * - a read past the configured ITCM, and one of the memory window, answer DECERR;
 * - locked, a secure privileged read of the ITCM answers OKAY with the word, no record;
 * - locked, a secure unprivileged read of the private DTCM window answers SLVERR;
 * - locked, an unprivileged read of the public DTCM answers OKAY with the word, no record.
 * Each refused or unmapped read logs exactly one record: ErrSrcSubordinate, uncorrectable,
 * address = the burst's start address (high word 0), syndrome = the AXI response code
 * (SLVERR 2, DECERR 3), requester kind SrcAxiSub.
 */
#include "top_err_lib.h"

#define SUBRD_ADDR 0x40000090u
#define SUBRD_GO   0x40000094u
#define SUBRD_DATA_OFF 0x108u

#define PROT_PRIV      1u
#define PROT_NONSECURE 2u
#define RESP_OKAY      0u
#define RESP_SLVERR    2u
#define RESP_DECERR    3u

static uint32_t subrd_seq;

/* Asks for one subordinate read; returns 0 when the testbench saw the expected response (the
 * data word in *data), else an exit code. */
static int sub_read(uint32_t mbox, uint32_t addr, uint32_t prot, uint32_t resp, uint32_t *data) {
  uint32_t reply = mbox + ERR_REPLY_OFF;
  uint32_t want;
  subrd_seq++;
  want = 0x5B000000u | (subrd_seq << 8);
  top_wr32(SUBRD_ADDR, addr);
  top_wr32(SUBRD_GO, prot | (resp << 4));
  for (uint32_t i = 0; i < 20000u; i++) {
    uint32_t v = top_rd32(reply);
    if ((v & 0xFFFFFF00u) == want) {
      *data = top_rd32(mbox + SUBRD_DATA_OFF);
      if ((v & 0xFFu) != (resp << 4)) {
        err_fail("subordinate read response", (v >> 4) & 3u, resp);
        return ERR_RC_SUB;
      }
      return 0;
    }
  }
  con_puts("no subordinate reply\n");
  return ERR_RC_SUB;
}

/* One read: the response, and either the data word and no record, or exactly one record. */
static int one(uint32_t mbox, uint32_t addr, uint32_t prot, uint32_t resp, uint32_t word) {
  uint32_t data;
  int      rc;
  int      bank;
  emu_reset_state(err_nbanks);
  rc = sub_read(mbox, addr, prot, resp, &data);
  if (rc != 0) return rc;
  if (resp == RESP_OKAY) {
    if (data != word) {
      err_fail("subordinate read data", data, word);
      return ERR_RC_DATA;
    }
    return emu_check_n(ANY, 0);
  }
  bank = emu_find(SRC_SUB, 100);
  rc = emu_check(bank, SRC_SUB, SEV_UNCORR, 0, addr, resp, KIND_SUB, ANY);
  if (rc != 0) return rc;
  return emu_check_n(ANY, 1);
}

extern char __bss_end[];

int main(void) {
  struct top_sys s;
  uint32_t       itcm;
  uint32_t       priv;
  uint32_t       pub;
  uint32_t       v;
  int            rc;
  err_trap_install();
  con_puts("top_err_subrd: control core running\n");
  rc = top_probe(&s);
  if (rc != 0) return rc;
  err_nbanks = (s.nharts == 4) ? 8u : 2u;
  itcm = s.itcm_bytes - 0x40u;
  priv = ((uint32_t)__bss_end + 0x1Fu) & ~0xFu; /* private window, below the stack */
  pub = s.mbox + 0x280u;
  top_wr32(s.mbox + ERR_REPLY_OFF, 0);
  err_sw(itcm, 0xC0DE1001u);
  err_sw(priv, 0xC0DE1002u);
  err_sw(pub, 0xC0DE1003u);

  con_puts("unlocked: secure unprivileged ITCM read\n");
  rc = one(s.mbox, itcm, 0, RESP_OKAY, 0xC0DE1001u);
  if (rc != 0) return rc;
  con_puts("unlocked: non-secure ITCM read\n");
  rc = one(s.mbox, itcm, PROT_NONSECURE | PROT_PRIV, RESP_SLVERR, 0);
  if (rc != 0) return rc;
  con_puts("read past the ITCM\n");
  rc = one(s.mbox, s.itcm_bytes + 0x20u, PROT_PRIV, RESP_DECERR, 0);
  if (rc != 0) return rc;
  con_puts("read of the memory window\n");
  rc = one(s.mbox, 0x80000100u, PROT_PRIV, RESP_DECERR, 0);
  if (rc != 0) return rc;

  sysctrl_wr(IDSCP_SYSCTRL_SUB_LOCK_OFFSET, IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK);
  if ((v = sysctrl_rd(IDSCP_SYSCTRL_SUB_LOCK_OFFSET)) != IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK) {
    err_fail("SUB_LOCK", v, IDSCP_SYSCTRL_SUB_LOCK_LOCK_MASK);
    return ERR_RC_DATA;
  }
  con_puts("locked: secure privileged ITCM read\n");
  rc = one(s.mbox, itcm, PROT_PRIV, RESP_OKAY, 0xC0DE1001u);
  if (rc != 0) return rc;
  con_puts("locked: unprivileged private DTCM read\n");
  rc = one(s.mbox, priv, 0, RESP_SLVERR, 0);
  if (rc != 0) return rc;
  con_puts("locked: unprivileged public DTCM read\n");
  rc = one(s.mbox, pub, 0, RESP_OKAY, 0xC0DE1003u);
  if (rc != 0) return rc;

  if (err_trap_count != 0) return ERR_RC_TRAP;
  con_puts("top_err_subrd: all checks passed\n");
  return 0;
}
