/* top_irq, control-core part: the interrupt controller at the top level.
 * From a fixed seed, every source gets a priority (0 to 7), a trigger (level or edge) and
 * exactly one context (the control core, context 0, or compute hart h, context 1 + h) or
 * none, the contexts in turn; every context gets a threshold (0 to 2). The sources are raised once each, in a random
 * order, in rounds of eight through TOP_IRQ_RAISE, while every context's threshold is 7: the
 * round waits until PENDING shows all of them, acknowledges the sources that no context may
 * take, then opens the thresholds. Each context's handler then claims its eligible sources,
 * which must arrive in the order the interrupt controller page specifies (highest priority
 * first, lowest index on a tie), acknowledges (TOP_IRQ_ACK) and completes them. The expected
 * logs and the PENDING state after each round are computed here from the programmed values.
 * The compute harts run their own kernels (top_cmp_kernels.h) meanwhile; their results are
 * checked against top_expected.py.
 * Then the timer (MTIMECMP) and software (MSIP) interrupts of the control core and of compute
 * hart 0, and one interrupt to each of compute hart 0 and the control core for the testbench's
 * latency figures (TOP_IRQ_BENCH_ARM).
 */
/* Size: the image must fit the smallest configuration's 4 KB ITCM. */
#pragma GCC optimize("Os")
#include "top_ctrl_lib.h"
#include "top_expected.h"
#include "top_irq_lib.h"

#define ROUND       8u
#define WAIT_LIMIT  200000u
#define NO_CTX      7u
#define ERR_PEND    20  /* a raised source did not become pending */
#define ERR_COUNT   21  /* a context's log did not reach its expected count */
#define ERR_ORDER   22  /* a context claimed a source out of the expected order */
#define ERR_AFTER   23  /* PENDING after a round differs from the model */
#define ERR_TMR     24  /* a timer or software interrupt was not taken exactly once */
#define ERR_CAUSE   25  /* a handler saw an unexpected mcause */

static const uint32_t expected_crc[4] = {
  TOP_KERNEL_EXPECTED_0, TOP_KERNEL_EXPECTED_1, TOP_KERNEL_EXPECTED_2, TOP_KERNEL_EXPECTED_3
};

static uint32_t        rng = 0x1D5C1A71u;
static uint8_t         src_prio[64];
static uint8_t         src_ctx[64];
static uint8_t         perm[64];
static uint8_t         thr[5];
static uint32_t        exp_cnt[5];
static struct irq_log *logs;

static uint32_t rnd(void) {
  rng = rng * 1664525u + 1013904223u;
  return rng >> 8;
}

static void __attribute__((interrupt("machine"), aligned(4))) ctrl_handler(void) {
  irq_service(0, logs + 4);
}

static struct irq_log *log_of(uint32_t ctx) {
  return ctx == 0 ? logs + 4 : logs + (ctx - 1);
}

static uint64_t rd_pending(void) {
  uint64_t lo = top_rd32(INTC_REG(IDSCP_INTC_PENDING_LO_OFFSET));
  uint64_t hi = top_rd32(INTC_REG(IDSCP_INTC_PENDING_HI_OFFSET));
  return lo | (hi << 32);
}

static void set_thresholds(uint32_t nctx, int open) {
  for (uint32_t c = 0; c < nctx; c++) {
    top_wr32(INTC_REG(IDSCP_INTC_THRESHOLD_OFFSET(c)), open ? thr[c] : 7u);
  }
}

static int wait_count(uint32_t ctx, volatile uint32_t *field, uint32_t n) {
  for (uint32_t i = 0; i < WAIT_LIMIT; i++) {
    if (*field == n) return 0;
  }
  con_puts("ctx ");
  con_hex(ctx);
  con_puts(" count ");
  con_hex(*field);
  con_puts(" expected ");
  con_hex(n);
  con_putc('\n');
  return ERR_COUNT;
}

static int deliverable(uint32_t s) {
  uint32_t c = src_ctx[s];
  return c != NO_CTX && (src_prio[s] & 7u) > thr[c];
}

/* One round: perm[first .. first + n - 1], n <= ROUND. edge_pend accumulates the undelivered
 * edge sources, which stay pending. The model (claim order per context: priority, then index)
 * is computed before the raise, so that the undelivered sources are acknowledged within the
 * agent's time limit. */
static int round_run(uint32_t nctx, uint32_t first, uint32_t n, uint64_t *edge_pend) {
  uint64_t batch = 0;
  uint64_t pend = 0;
  uint32_t base[5];
  uint8_t  idx[ROUND];
  uint8_t  order[ROUND];
  uint32_t norder = 0;
  for (uint32_t c = 0; c < nctx; c++) base[c] = exp_cnt[c];
  /* The batch in ascending index order (insertion sort), then by descending priority. */
  for (uint32_t i = 0; i < n; i++) {
    uint32_t j = i;
    uint8_t  s = perm[first + i];
    while (j > 0 && idx[j - 1] > s) {
      idx[j] = idx[j - 1];
      j--;
    }
    idx[j] = s;
  }
  for (uint32_t p = 7; p >= 1; p--) {
    for (uint32_t i = 0; i < n; i++) {
      uint32_t s = idx[i];
      if ((src_prio[s] & 7u) == p && deliverable(s)) {
        order[norder++] = (uint8_t)s;
        exp_cnt[src_ctx[s]]++;
      }
    }
  }
  for (uint32_t i = 0; i < n; i++) {
    uint32_t s = perm[first + i];
    uint32_t edge = (src_prio[s] >> 3) & 1u;
    batch |= 1ull << s;
    top_wr32(TOP_IRQ_RAISE, ((1u + (rnd() & 31u)) << 8) | (edge << 7) | s);
  }
  for (uint32_t i = 0; i < WAIT_LIMIT && (pend & batch) != batch; i++) pend = rd_pending();
  if ((pend & batch) != batch) return ERR_PEND;
  for (uint32_t i = 0; i < n; i++) {
    uint32_t s = idx[i];
    if (!deliverable(s)) {
      top_wr32(TOP_IRQ_ACK, s);
      if (src_prio[s] & 8u) *edge_pend |= 1ull << s;
    }
  }
  set_thresholds(nctx, 1);
  for (uint32_t c = 0; c < nctx; c++) {
    int rc = wait_count(c, &log_of(c)->count, exp_cnt[c]);
    if (rc != 0) return rc;
  }
  set_thresholds(nctx, 0);
  for (uint32_t i = 0; i < norder; i++) {
    uint32_t s = order[i];
    uint32_t c = src_ctx[s];
    uint32_t got = log_of(c)->ids[base[c]++];
    if (got != s) {
      con_puts("ctx ");
      con_hex(c);
      con_puts(" claimed ");
      con_hex(got);
      con_puts(" expected ");
      con_hex(s);
      con_putc('\n');
      return ERR_ORDER;
    }
  }
  irq_spin(40);
  pend = rd_pending();
  if (pend != *edge_pend) {
    con_puts("pending ");
    con_hex((uint32_t)(pend >> 32));
    con_hex((uint32_t)pend);
    con_putc('\n');
    return ERR_AFTER;
  }
  return 0;
}

/* Timer then software interrupt of context ctx, each taken exactly once. */
static int tmr_sw(uint32_t ctx) {
  struct irq_log *lg = log_of(ctx);
  uint32_t        lo = top_rd32(INTC_REG(IDSCP_INTC_MTIME_LO_OFFSET));
  uint32_t        hi = top_rd32(INTC_REG(IDSCP_INTC_MTIME_HI_OFFSET));
  uint32_t        at = lo + 400u;
  if (at < lo) hi++;
  top_wr32(INTC_REG(IDSCP_INTC_MTIMECMP_LO_OFFSET(ctx)), 0xFFFFFFFFu);
  top_wr32(INTC_REG(IDSCP_INTC_MTIMECMP_HI_OFFSET(ctx)), hi);
  top_wr32(INTC_REG(IDSCP_INTC_MTIMECMP_LO_OFFSET(ctx)), at);
  if (wait_count(ctx, &lg->mti, 1) != 0) return ERR_TMR;
  top_wr32(INTC_REG(IDSCP_INTC_MSIP_OFFSET(ctx)), 1);
  if (wait_count(ctx, &lg->msi, 1) != 0) return ERR_TMR;
  irq_spin(200);
  if (lg->mti != 1 || lg->msi != 1) return ERR_TMR;
  return 0;
}

/* One edge source of priority 7 enabled for context ctx alone, raised with the testbench
 * armed for the latency figure, and taken once. */
static int latency(uint32_t nctx, uint32_t nsrc, uint32_t ctx) {
  uint32_t s = nsrc - 1u;
  uint32_t reg = s >> 5;
  for (uint32_t c = 0; c < nctx; c++) {
    uint32_t off = reg ? IDSCP_INTC_ENABLE_HI_OFFSET(c) : IDSCP_INTC_ENABLE_LO_OFFSET(c);
    uint32_t v = top_rd32(INTC_REG(off)) & ~(1u << (s & 31u));
    if (c == ctx) v |= 1u << (s & 31u);
    top_wr32(INTC_REG(off), v);
  }
  uint32_t toff = reg ? IDSCP_INTC_TRIGGER_HI_OFFSET : IDSCP_INTC_TRIGGER_LO_OFFSET;
  uint32_t trig = top_rd32(INTC_REG(toff)) & ~(1u << (s & 31u));
  /* Level first: an edge left pending from its round is dropped (its pin is low). */
  top_wr32(INTC_REG(toff), trig);
  irq_spin(4);
  top_wr32(INTC_REG(toff), trig | (1u << (s & 31u)));
  top_wr32(INTC_REG(IDSCP_INTC_PRIORITY_OFFSET(s)), 7);
  exp_cnt[ctx]++;
  top_wr32(TOP_IRQ_BENCH_ARM, (ctx << 8) | s);
  top_wr32(TOP_IRQ_RAISE, (20u << 8) | (1u << 7) | s);
  if (wait_count(ctx, &log_of(ctx)->count, exp_cnt[ctx]) != 0) return ERR_COUNT;
  if (log_of(ctx)->ids[exp_cnt[ctx] - 1u] != s) return ERR_ORDER;
  return 0;
}

int main(void) {
  struct top_sys s;
  uint32_t       nsrc;
  uint32_t       nctx;
  uint64_t       edge_pend = 0;
  uint32_t       crc;
  int            rc;
  rc = top_probe(&s);
  if (rc != 0) return rc;
  nsrc = ((s.config & IDSCP_SYSCTRL_CONFIG_CONFIG_ID_MASK) == 0) ? 64u : 16u;
  nctx = 1u + s.nharts;
  logs = (struct irq_log *)(s.mbox + TOP_IRQ_LOG_OFF);
  for (uint32_t c = 0; c < 5; c++) {
    volatile uint32_t *w = (volatile uint32_t *)(logs + c);
    for (uint32_t i = 0; i < sizeof(struct irq_log) / 4u; i++) w[i] = 0;
  }
  /* Configuration from the seed: src_prio bits 2:0 priority, bit 3 edge. */
  for (uint32_t c = 0; c < nctx; c++) thr[c] = (uint8_t)(rnd() % 3u);
  set_thresholds(nctx, 0);
  for (uint32_t c = 0; c < nctx; c++) {
    uint32_t en[2] = {0, 0};
    for (uint32_t i = 0; i < nsrc; i++) {
      if (c == 0) {
        uint32_t r = rnd();
        src_prio[i] = (uint8_t)((r & 7u) | ((r >> 4) & 8u));
        /* Contexts in turn (every context gets sources), then none, shifted at random. */
        src_ctx[i] = (uint8_t)((i + ((r >> 12) & 1u)) % (nctx + 1u));
        if (src_ctx[i] == nctx) src_ctx[i] = NO_CTX;
        top_wr32(INTC_REG(IDSCP_INTC_PRIORITY_OFFSET(i)), src_prio[i] & 7u);
        perm[i] = (uint8_t)i;
      }
      if (src_ctx[i] == c) en[i >> 5] |= 1u << (i & 31u);
    }
    top_wr32(INTC_REG(IDSCP_INTC_ENABLE_LO_OFFSET(c)), en[0]);
    top_wr32(INTC_REG(IDSCP_INTC_ENABLE_HI_OFFSET(c)), en[1]);
    if (top_rd32(INTC_REG(IDSCP_INTC_ENABLE_LO_OFFSET(c))) != en[0]) return TOP_ERR_HRC;
  }
  {
    uint32_t tr[2] = {0, 0};
    for (uint32_t i = 0; i < nsrc; i++) tr[i >> 5] |= ((src_prio[i] >> 3) & 1u) << (i & 31u);
    top_wr32(INTC_REG(IDSCP_INTC_TRIGGER_LO_OFFSET), tr[0]);
    top_wr32(INTC_REG(IDSCP_INTC_TRIGGER_HI_OFFSET), tr[1]);
  }
  for (uint32_t i = nsrc - 1u; i > 0; i--) {
    uint32_t j = rnd() % (i + 1u);
    uint8_t  t = perm[i];
    perm[i] = perm[j];
    perm[j] = t;
  }
  top_wr32(TOP_IRQ_BENCH_CTRL, (uint32_t)&ctrl_handler);
  irq_enable(ctrl_handler);
  logs[4].ready = 1;
  /* Release the harts; the rounds start once every hart has enabled its interrupts, while
   * they run their kernels. */
  rc = top_set_windows();
  if (rc != 0) return rc;
  rc = top_write_args(&s, s.nharts, TOP_CRC_LEN);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_release(h, TOP_CMP_ENTRY);
    if (rc != 0) return rc;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = wait_count(1 + h, &logs[h].ready, 1);
    if (rc != 0) return rc;
  }
  for (uint32_t first = 0; first < nsrc; first += ROUND) {
    rc = round_run(nctx, first, ROUND, &edge_pend);
    if (rc != 0) return rc;
  }
  con_puts("top_irq: rounds done\n");
  rc = tmr_sw(0);
  if (rc != 0) return rc;
  rc = tmr_sw(1);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = top_wait(&s, h, &crc);
    if (rc != 0) return rc;
    if (crc != expected_crc[h]) return TOP_ERR_RESULT;
  }
  set_thresholds(nctx, 1);
  rc = latency(nctx, nsrc, 1);
  if (rc != 0) return rc;
  rc = latency(nctx, nsrc, 0);
  if (rc != 0) return rc;
  for (uint32_t c = 0; c < nctx; c++) {
    if (log_of(c)->other != 0) return ERR_CAUSE;
    con_puts("ctx ");
    con_hex(c);
    con_puts(" claims ");
    con_hex(log_of(c)->count);
    con_putc('\n');
  }
  con_puts("top_irq: all checks pass\n");
  return 0;
}
