/* top_dbg, compute part: hart 0 runs the known code of top_dbg_lib.h for the testbench's
 * debugger (halt, abstract access, steps, triggers) and reports DBG_OK or an error number in
 * its mailbox; every other hart runs DBG_CRC_PASSES passes of the table-driven CRC32 on its own
 * buffer, which the debugger halts, steps and resumes at random, and reports the result.
 */
#include "top_common.h"
#include "top_expected.h"
#include "top_dbg_lib.h"

#define DBG_CRC_PASSES 6

static volatile struct dbg_traps traps;
static volatile uint32_t         ld_var;
static volatile uint32_t         st_var;

static void __attribute__((interrupt("machine"), aligned(4))) trap_handler(void) {
  dbg_trap_record(&traps);
}

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t         table[256];
  uint8_t          buf[TOP_CRC_LEN];
  uint32_t         h = hart_index();
  uint32_t         crc;
  uint32_t         diff = 0;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox + h;
  if (h == 0) {
    __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
    crc = dbg_run(&traps, 1, &ld_var, &st_var);
  } else {
    top_crc32_table(table);
    top_fill(buf, TOP_CRC_LEN, h);
    crc = top_crc32(table, buf, TOP_CRC_LEN);
    for (int p = 1; p < DBG_CRC_PASSES; p++) {
      __asm__ volatile("" : : : "memory");
      diff |= top_crc32(table, buf, TOP_CRC_LEN) ^ crc;
    }
    if (diff != 0) crc = ~crc;
  }
  mb->result = crc;
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
