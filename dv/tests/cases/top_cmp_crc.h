/* Idaho-SCP whole-complex programs: the compute part of the CRC32 programs (top_demo,
 * top_crc4). Each released hart reads the argument block and starts crc_run on a stack of its
 * own at a fixed place (__stack_top - 4 KB * hart - TOP_CRC_SP_OFF). crc_run builds its
 * 256-entry CRC32 table and its buffer (byte i = (i * 7 + 3 + hart) & 0xff) on that stack,
 * runs one warm-up pass so that code, table and buffer are in the caches, then
 * TOP_CRC_PASSES - 1 measured passes between the benchmark markers, and hands the result to
 * crc_done, which writes it and then the done word to the hart's mailbox in the DTCM and
 * waits. A hart past the argument block's hart count only waits.
 *
 * QEMU variants (top_<name>_q<k>_cmp.c define TOP_QEMU_HART k before including this file):
 * main starts crc_run for hart k at the same stack address, with the same length, and
 * crc_done ends the program through tohost (0 when the result is TOP_CRC_EXPECTED_<k>).
 * crc_pass and crc_run are the first code of the image after the start-up code, so they sit
 * at the same addresses in the DUT image and in every variant (dv/scripts/qemu_compare.py
 * checks this and compares each hart's records from crc_run to crc_done with QEMU's).
 */
#ifndef TOP_CMP_CRC_H
#define TOP_CMP_CRC_H

#include <stdint.h>
#include "top_common.h"
#include "top_expected.h"

#define TOP_CRC_SP_OFF 256u

extern char __stack_top[];

/* noipa: the compiler may not treat the passes as one pure call and merge them. */
static uint32_t __attribute__((noinline, noipa)) crc_pass(const uint32_t *table,
                                                         const uint8_t *buf, uint32_t len) {
  return top_crc32(table, buf, len);
}

static void __attribute__((noinline, noipa, noreturn, section(".text.tail")))
crc_done(uint32_t h, uint32_t crc);

static void __attribute__((noinline, noipa, noreturn, used)) crc_run(uint32_t h, uint32_t len) {
  uint32_t table[256];
  uint8_t  buf[TOP_CRC_LEN];
  uint32_t crc;
  uint32_t diff = 0;
  if (len > TOP_CRC_LEN) len = TOP_CRC_LEN;
  top_crc32_table(table);
  top_fill(buf, len, h);
  crc = crc_pass(table, buf, len);
  top_wr32(TOP_MARK(h), TOP_MARK_CRC_BEGIN);
  __asm__ volatile("" ::: "memory");
  for (int p = 1; p < TOP_CRC_PASSES; p++) {
    diff |= crc_pass(table, buf, len) ^ crc;
  }
  if (diff != 0) crc = ~crc;  /* passes disagree: report a value that cannot match */
  __asm__ volatile("" : "+r"(crc) : : "memory");
  top_wr32(TOP_MARK(h), TOP_MARK_CRC_END);
  crc_done(h, crc);
}

/* Starts crc_run(h, len) on the hart's fixed stack place; does not return. */
static inline void __attribute__((noreturn)) crc_start(uint32_t h, uint32_t len) {
  register uint32_t a0 __asm__("a0") = h;
  register uint32_t a1 __asm__("a1") = len;
  uint32_t          sp = (uint32_t)(uintptr_t)__stack_top - (h << 12) - TOP_CRC_SP_OFF;
  __asm__ volatile("mv sp, %2\n\tj crc_run" : : "r"(a0), "r"(a1), "r"(sp) : "memory");
  __builtin_unreachable();
}

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

#ifndef TOP_QEMU_HART
static void __attribute__((noreturn, section(".text.tail"))) park(void) {
  for (;;) __asm__ volatile("wfi");
}

static void crc_done(uint32_t h, uint32_t crc) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  struct top_mbox *mb = (struct top_mbox *)a->mbox + h;
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  park();
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t h = hart_index();
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  crc_start(h, a->len);
}
#else
extern void test_exit(uint32_t code) __attribute__((noreturn));

static const uint32_t crc_expected[4] = {
  TOP_CRC_EXPECTED_0, TOP_CRC_EXPECTED_1, TOP_CRC_EXPECTED_2, TOP_CRC_EXPECTED_3
};

static void crc_done(uint32_t h, uint32_t crc) {
  test_exit(crc == crc_expected[h] ? 0u : 1u);
}

int main(void) {
  crc_start(TOP_QEMU_HART, TOP_CRC_LEN);
}
#endif

#endif
