/* Idaho-SCP whole-complex programs: the compute part of the CRC32 programs (top_demo,
 * top_crc4). Each released hart reads the argument block, builds its 256-entry CRC32 table
 * and its buffer (byte i = (i * 7 + 3 + hart) & 0xff) on its own stack, runs one warm-up pass
 * so that code, table and buffer are in the caches, then TOP_CRC_PASSES - 1 measured passes
 * between the benchmark markers, writes the result and then the done word to its mailbox in
 * the DTCM, and waits. A hart past the argument block's hart count only waits.
 */
#ifndef TOP_CMP_CRC_H
#define TOP_CMP_CRC_H

#include <stdint.h>
#include "top_common.h"
#include "top_expected.h"

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

static void __attribute__((noreturn)) park(void) {
  for (;;) __asm__ volatile("wfi");
}

/* noipa: the compiler may not treat the passes as one pure call and merge them. */
static uint32_t __attribute__((noinline, noipa)) crc_pass(const uint32_t *table,
                                                         const uint8_t *buf, uint32_t len) {
  return top_crc32(table, buf, len);
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t       table[256];
  uint8_t        buf[TOP_CRC_LEN];
  uint32_t       h = hart_index();
  uint32_t       len;
  uint32_t       crc;
  uint32_t       diff = 0;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) park();
  mb  = (struct top_mbox *)a->mbox + h;
  len = a->len;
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
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  park();
}

#endif
