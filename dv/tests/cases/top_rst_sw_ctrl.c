/* top_rst_sw, control-core part: software delivery of contexts (context transfer queue page,
 * "Registers", "Abort"). The harts compute their CRC32 passes and take hand-overs in their
 * hand-over interrupt handler (HART_AVAIL, HART_POP, HART_ACK; top_rst_cmp.c). The control
 * core pushes through DATA, polling STATUS.LEVEL so that it never pushes into a full queue:
 * 1. 8 words to hart 1 alone;
 * 2. a broadcast of 12 words to every hart;
 * 3. a broadcast of 32 words aborted once every hart has consumed the first 16 (half): BUSY and
 *    PENDING must clear and every hart's HART_AVAIL must show ABORTED with no word;
 * 4. a broadcast of 4 new words: each hart finds ABORTED, acknowledges, and takes exactly the
 *    4 new words.
 * Each hand-over's checksum (sum = sum * 33 + word) is computed here from the words pushed and
 * compared with what every hart reports; at the end the CRC32 results are checked too.
 */
#include "top_rst_lib.h"

#define SW_ERR_PUSH  40  /* the queue stayed full */
#define SW_ERR_RX    41  /* a hart did not report a hand-over, or reported a wrong sum */
#define SW_ERR_ABORT 42  /* the abort did not leave the state the page gives */

static struct rst_sw *sw_of(const struct top_sys *s, uint32_t h) {
  return (struct rst_sw *)(s->mbox + RST_SW_OFF) + h;
}

static uint32_t sw_word(uint32_t round, uint32_t i) {
  return 0xC0000000u + (round << 16) + i * 0x0101u + 7u;
}

/* Starts a software hand-over of <count> words to <mask> and pushes the first <push> words;
 * returns their checksum. */
static int sw_send(const struct top_sys *s, uint32_t mask, uint32_t bcast, uint32_t count,
                   uint32_t push, uint32_t round, uint32_t *sum) {
  uint32_t entries = (s->nharts == 4u) ? 16u : 4u;
  uint32_t acc = 0;
  for (uint32_t h = 0; h < s->nharts; h++) {
    if (mask & (1u << h)) sw_of(s, h)->len = count;
  }
  ctq_wr(IDSCP_CTQ_CONFIG_OFFSET, mask | (count << IDSCP_CTQ_CONFIG_COUNT_SHIFT) |
                                      (bcast ? IDSCP_CTQ_CONFIG_BCAST_MASK : 0u));
  for (uint32_t i = 0; i < push; i++) {
    uint32_t t;
    for (t = 0; t < 100000u; t++) {
      uint32_t level = (ctq_rd(IDSCP_CTQ_STATUS_OFFSET) & IDSCP_CTQ_STATUS_LEVEL_MASK) >>
                       IDSCP_CTQ_STATUS_LEVEL_SHIFT;
      if (level < entries) break;
    }
    if (t == 100000u) return SW_ERR_PUSH;
    ctq_wr(IDSCP_CTQ_DATA_OFFSET, sw_word(round, i));
    acc = acc * 33u + sw_word(round, i);
  }
  *sum = acc;
  return 0;
}

/* Waits until every hart of <mask> has completed <done> hand-overs, the last with <sum>. */
static int sw_expect(const struct top_sys *s, uint32_t mask, const uint32_t *done,
                     uint32_t sum) {
  for (uint32_t h = 0; h < s->nharts; h++) {
    uint32_t t;
    struct rst_sw *sw = sw_of(s, h);
    for (t = 0; t < 200000u && sw->completed < done[h]; t++) {
    }
    if (sw->completed != done[h] || ((mask & (1u << h)) && sw->result != sum)) {
      con_puts("hart ");
      con_hex(h);
      con_puts(" hand-overs ");
      con_hex(sw->completed);
      con_puts(" sum ");
      con_hex(sw->result);
      con_puts(" expected ");
      con_hex(sum);
      con_putc('\n');
      return SW_ERR_RX;
    }
  }
  return 0;
}

int main(void) {
  struct top_sys s;
  uint32_t       starts[4] = {1, 1, 1, 1};
  uint32_t       ctx[4] = {0, 0, 0, 0};
  uint32_t       done[4] = {0, 0, 0, 0};
  uint32_t       all;
  uint32_t       sum;
  uint32_t       st;
  int            rc;
  con_puts("top_rst_sw: control core running\n");
  rc = rst_setup(&s, 3, RST_NO_HANG, 0, RST_NO_HANG, 0, 1);
  if (rc != 0) return rc;
  all = (1u << s.nharts) - 1u;
  for (uint32_t h = 0; h < s.nharts; h++) {
    struct rst_sw *sw = sw_of(&s, h);
    sw->len = 0xFFFFu;
    sw->sum = 0;
    sw->count = 0;
    sw->aborted = 0;
    sw->result = 0;
    sw->completed = 0;
  }
  rc = rst_release_all(&s);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    rc = rst_wait_starts(&s, h, 1);
    if (rc != 0) return rc;
  }
  /* 1. One hart. */
  rc = sw_send(&s, 1u << 1, 0, 8, 8, 1, &sum);
  if (rc == 0) rc = rst_ctq_wait();
  done[1] = 1;
  if (rc == 0) rc = sw_expect(&s, 1u << 1, done, sum);
  if (rc != 0) return rc;
  con_puts("hand-over to hart 1 done\n");
  /* 2. Broadcast. */
  rc = sw_send(&s, all, 1, 12, 12, 2, &sum);
  if (rc == 0) rc = rst_ctq_wait();
  for (uint32_t h = 0; h < s.nharts; h++) done[h]++;
  if (rc == 0) rc = sw_expect(&s, all, done, sum);
  if (rc != 0) return rc;
  con_puts("broadcast done\n");
  /* 3. Abort after every hart has consumed half of a 32-word broadcast (the interrupt is
   * raised once min(COUNT, CtqEntries) words are in the queue). */
  rc = sw_send(&s, all, 1, 32, 16, 3, &sum);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    uint32_t t;
    for (t = 0; t < 200000u && sw_of(&s, h)->count < 16u; t++) {
    }
    if (sw_of(&s, h)->count != 16u) return SW_ERR_RX;
  }
  ctq_wr(IDSCP_CTQ_ABORT_OFFSET, 1);
  st = ctq_rd(IDSCP_CTQ_STATUS_OFFSET);
  if ((st & (IDSCP_CTQ_STATUS_BUSY_MASK | IDSCP_CTQ_STATUS_PENDING_MASK |
             IDSCP_CTQ_STATUS_LEVEL_MASK | IDSCP_CTQ_STATUS_HELD_MASK)) != 0u) {
    con_puts("status after the abort ");
    con_hex(st);
    con_putc('\n');
    return SW_ERR_ABORT;
  }
  for (uint32_t h = 0; h < s.nharts; h++) {
    uint32_t av = ctq_rd(IDSCP_CTQ_HART_AVAIL_OFFSET(h));
    if ((av & IDSCP_CTQ_HART_AVAIL_ABORTED_MASK) == 0u ||
        (av & IDSCP_CTQ_HART_AVAIL_WORDS_MASK) != 0u) {
      con_puts("hart avail after the abort ");
      con_hex(av);
      con_putc('\n');
      return SW_ERR_ABORT;
    }
  }
  con_puts("abort mid-broadcast done\n");
  /* 4. A new broadcast: every hart acknowledges the abort and takes only the new words. */
  rc = sw_send(&s, all, 1, 4, 4, 4, &sum);
  if (rc == 0) rc = rst_ctq_wait();
  for (uint32_t h = 0; h < s.nharts; h++) done[h]++;
  if (rc == 0) rc = sw_expect(&s, all, done, sum);
  if (rc != 0) return rc;
  for (uint32_t h = 0; h < s.nharts; h++) {
    if (sw_of(&s, h)->aborted != 1u) return SW_ERR_ABORT;
  }
  con_puts("hand-over after the abort done\n");
  rc = rst_check_all(&s, starts, ctx);
  if (rc != 0) return rc;
  con_puts("top_rst_sw: all harts match\n");
  return 0;
}
