/* top_rst_*, compute part: every released hart clears its done word, counts its start,
 * publishes the address of its context entry, builds its CRC32 table and its own buffer
 * (byte i = (i * 7 + 3 + hart) & 0xff, top_common.h) and runs rst_args.passes passes of the
 * table-driven CRC32, with a heartbeat to the watchdog every RST_CHUNK bytes when
 * rst_args.beat is set. It writes the result and then the done word to its mailbox and waits.
 * A restart by reset enters at _start (crt0) and redoes everything; a restart with a context
 * enters at rst_ctx_entry, which checks the context's s2 to s11 and then redoes the work.
 * With rst_args.sw_rx the harts take software hand-overs of the queue in their hand-over
 * interrupt handler (struct rst_sw) while they compute.
 * With rst_args.stream, harts other than 0 first stream over their regions (top_common.h).
 * rst_args.hang_hart stops its heartbeat after its first pass and spins forever, unless it was
 * started from a context. rst_args.fault_hart first tries a push and a CONFIG write to the
 * context transfer queue, which only the control core may do: each must take a store access
 * fault (mcause 7, mtval the address), counted in rst_info.faults.
 */
#include "idscp_regs.h"
#include "top_rst.h"
#include "top_expected.h"

void rst_ctx_entry(void);

/* Context entry: sp from tp (the context's x4), then the count of s2 to s11 that differ from
 * rst_ctx_value in a1, the context's a0 in a0, into rst_main. */
__asm__(
    "  .section .text\n"
    "  .globl rst_ctx_entry\n"
    "  .align 2\n"
    "rst_ctx_entry:\n"
    "  la    sp, __stack_top\n"
    "  slli  t0, tp, 12\n"
    "  sub   sp, sp, t0\n"
    "  li    a1, 0\n"
    "  li    t1, 0x5EED0000\n"
    "  add   t1, t1, tp\n"
    "  .irp  r, 18, 19, 20, 21, 22, 23, 24, 25, 26, 27\n"
    "  li    t2, \\r << 8\n"
    "  add   t2, t2, t1\n"
    "  beq   x\\r, t2, 1f\n"
    "  addi  a1, a1, 1\n"
    "1:\n"
    "  .endr\n"
    "  call  rst_main\n"
    "2:\n"
    "  j     2b\n"
    "  .globl rst_bench_entry\n"
    "  .align 3\n"
    "rst_bench_entry:\n"
    "  csrr  t0, mhartid\n"
    "  addi  tp, t0, -1\n"
    "  la    sp, __stack_top\n"
    "  slli  t0, tp, 12\n"
    "  sub   sp, sp, t0\n"
    "  li    a0, 0\n"
    "  li    a1, 0\n"
    "  call  rst_main\n"
    "3:\n"
    "  j     3b\n");
void rst_bench_entry(void);

/* Streaming loads over the hart's region (top_common.h), eight words an iteration. */
static void stream(uint32_t h) {
  const volatile uint32_t *p =
      (const volatile uint32_t *)(TOP_STREAM_BASE + h * TOP_STREAM_STRIDE);
  uint32_t sum = 0;
  for (uint32_t i = 0; i < TOP_STREAM_BYTES / 4u; i += 8u) {
    sum += p[i] + p[i + 1] + p[i + 2] + p[i + 3] + p[i + 4] + p[i + 5] + p[i + 6] + p[i + 7];
  }
  __asm__ volatile("" : : "r"(sum));
}

static volatile uint32_t fault_count;

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((noreturn)) park(void) {
  for (;;) __asm__ volatile("wfi");
}

/* Trap handler of the fault probe: counts store access faults at the expected address and
 * skips the faulting instruction (2 or 4 bytes). Anything else ends the test. */
static void __attribute__((interrupt("machine"), aligned(4))) fault_handler(void) {
  uint32_t cause;
  uint32_t epc;
  uint32_t tval;
  uint16_t insn;
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  __asm__ volatile("csrr %0, mepc" : "=r"(epc));
  __asm__ volatile("csrr %0, mtval" : "=r"(tval));
  if (cause == 7u && (tval == IDSCP_CTQ_BASE + IDSCP_CTQ_DATA_OFFSET ||
                      tval == IDSCP_CTQ_BASE + IDSCP_CTQ_CONFIG_OFFSET)) {
    fault_count = fault_count + 1u;
  } else {
    top_wr32(0x80010000u, ((0x500u + (cause & 0xFFu)) << 1) | 1u);
  }
  insn = *(volatile uint16_t *)epc;
  epc += ((insn & 3u) == 3u) ? 4u : 2u;
  __asm__ volatile("csrw mepc, %0" : : "r"(epc));
}

/* Hand-over interrupt (cause 17): HART_AVAIL first, so that a pop is only made for a word
 * available now and an aborted hand-over is seen as ABORTED, never as a faulting pop. */
static void __attribute__((interrupt("machine"), aligned(4))) handover_handler(void) {
  const volatile struct rst_args *a = (const volatile struct rst_args *)TOP_ARGS;
  uint32_t       h = 0;
  struct rst_sw *sw;
  uint32_t       cause;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  __asm__ volatile("csrr %0, mcause" : "=r"(cause));
  if (cause != 0x80000011u) {
    top_wr32(0x80010000u, ((0x600u + (cause & 0xFFu)) << 1) | 1u);
    for (;;) {
    }
  }
  sw = (struct rst_sw *)(a->base.mbox + RST_SW_OFF) + h;
  for (;;) {
    uint32_t avail = top_rd32(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_AVAIL_OFFSET(h));
    uint32_t n = (avail & IDSCP_CTQ_HART_AVAIL_WORDS_MASK) >> IDSCP_CTQ_HART_AVAIL_WORDS_SHIFT;
    if (avail & IDSCP_CTQ_HART_AVAIL_ABORTED_MASK) {
      sw->aborted = sw->aborted + 1u;
      sw->sum = 0;
      sw->count = 0;
      top_wr32(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_ACK_OFFSET(h), 1u);
      continue;
    }
    if (n == 0u) return;
    for (uint32_t i = 0; i < n; i++) {
      uint32_t w = top_rd32(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_POP_OFFSET(h));
      sw->sum = sw->sum * 33u + w;
      sw->count = sw->count + 1u;
    }
    if (sw->count >= sw->len) {
      sw->result = sw->sum;
      sw->completed = sw->completed + 1u;
      sw->sum = 0;
      sw->count = 0;
      top_wr32(IDSCP_CTQ_BASE + IDSCP_CTQ_HART_ACK_OFFSET(h), 1u);
      return;
    }
  }
}

static void heartbeat(uint32_t h) {
  top_wr32(IDSCP_WDT_BASE + IDSCP_WDT_HEARTBEAT_OFFSET(h), IDSCP_WDT_HEARTBEAT_BEAT_MASK);
}

/* noipa: the compiler may not treat the passes as one pure call and merge them. */
static uint32_t __attribute__((noinline, noipa)) crc_pass(const uint32_t *table,
                                                         const uint8_t *buf, uint32_t len,
                                                         uint32_t beat, uint32_t h) {
  uint32_t crc = 0xFFFFFFFFu;
  for (uint32_t i = 0; i < len; i++) {
    crc = table[(crc ^ buf[i]) & 0xFFu] ^ (crc >> 8);
    if (beat && (i & (RST_CHUNK - 1u)) == RST_CHUNK - 1u) heartbeat(h);
  }
  return ~crc;
}

static void fault_probe(void) {
  uint32_t old;
  __asm__ volatile("csrrw %0, mtvec, %1" : "=r"(old) : "r"((uint32_t)fault_handler));
  top_wr32(IDSCP_CTQ_BASE + IDSCP_CTQ_DATA_OFFSET, 0x12345678u);
  top_wr32(IDSCP_CTQ_BASE + IDSCP_CTQ_CONFIG_OFFSET,
           (1u << IDSCP_CTQ_CONFIG_COUNT_SHIFT) | 1u);
  __asm__ volatile("fence" ::: "memory");
  __asm__ volatile("csrw mtvec, %0" : : "r"(old));
}

void __attribute__((noreturn, used)) rst_main(uint32_t from_ctx, uint32_t bad_regs) {
  const volatile struct rst_args *a = (const volatile struct rst_args *)TOP_ARGS;
  uint32_t         table[256];
  uint8_t          buf[TOP_CRC_LEN];
  uint32_t         h = hart_index();
  uint32_t         len;
  uint32_t         crc = 0;
  uint32_t         diff = 0;
  uint32_t         beat;
  struct top_mbox *mb;
  struct rst_info *info;
  if (a->base.magic != TOP_ARGS_MAGIC || h >= a->base.nharts) park();
  mb   = (struct top_mbox *)a->base.mbox + h;
  info = (struct rst_info *)(a->base.mbox + RST_INFO_OFF) + h;
  beat = a->beat;
  info->entry = (uint32_t)rst_ctx_entry;
  mb->pad[1] = (uint32_t)rst_bench_entry;
  mb->done = 0;
  __asm__ volatile("fence" ::: "memory");
  mb->pad[0] = mb->pad[0] + 1u;
  if (from_ctx == RST_FROM_CTX) {
    if (bad_regs == 0u) {
      info->ctx_ok = info->ctx_ok + 1u;
    } else {
      info->ctx_bad = info->ctx_bad + 1u;
    }
  }
  if (beat) heartbeat(h);
  if (a->sw_rx != 0u) {
    __asm__ volatile("csrw mtvec, %0" : : "r"((uint32_t)handover_handler));
    __asm__ volatile("csrs mie, %0" : : "r"(1u << 17));
    __asm__ volatile("csrsi mstatus, 8");
  }
  if (h == a->fault_hart) {
    fault_count = 0;
    fault_probe();
    info->faults = fault_count;
  }
  if (a->stream != 0u && h != 0u) {
    for (uint32_t p = 0; p < a->stream; p++) stream(h);
  }
  len = a->base.len;
  if (len > TOP_CRC_LEN) len = TOP_CRC_LEN;
  top_crc32_table(table);
  top_fill(buf, len, h);
  if (beat) heartbeat(h);
  for (uint32_t p = 0; p < a->passes; p++) {
    uint32_t c = crc_pass(table, buf, len, beat, h);
    if (p == 0) crc = c;
    diff |= c ^ crc;
    /* The hang: no more heartbeats, the hart keeps running a tight loop. */
    if (h == a->hang_hart && from_ctx != RST_FROM_CTX) {
      for (;;) __asm__ volatile("" ::: "memory");
    }
  }
  if (diff != 0) crc = ~crc;  /* passes disagree: report a value that cannot match */
  mb->result = crc;
  __asm__ volatile("fence" ::: "memory");
  mb->done = TOP_DONE(h);
  park();
}

int main(void) {
  rst_main(0, 0);
}
