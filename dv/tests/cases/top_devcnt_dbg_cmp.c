/* top_devcnt_dbg, compute part: every released hart reads its counter register (top_devcnt.h,
 * a device with a read side effect) DEVDBG_ROUNDS times through one load instruction,
 * devdbg_load, while the debugger halts hart 0 at random times (dv/tb/top/tb_top_devcnt_dbg.svh).
 * A halt whose dpc is that load is resumed past it with a5 = 0: the instruction is skipped, as
 * a debugger that resumes elsewhere does. A read returning 0 is such a skipped instruction; the
 * values 1 to the last one read must each have been read exactly once (a bus read performed
 * for an instruction that never executed leaves its value unseen). The load's address is
 * stored to DEVDBG_MARK(h). Result: top_devcnt.h; mailbox pad[1]: the skipped reads.
 */
#include "idscp_regs.h"
#include "top_common.h"
#include "top_devcnt.h"

#define DEVCNT_SEEN    512u
#define DEVDBG_ROUNDS  160u
#define DEVDBG_MARK(h) (0x80040620u + 4u * (unsigned)(h))

static volatile uint8_t  seen[4][DEVCNT_SEEN];
static volatile uint32_t last_value[4];
static volatile uint32_t skipped[4];

/* One device read through the one labelled load (uncompressed, so that the debugger's skip is
 * dpc + 4): a0 the address, the value in a0. */
extern uint32_t devdbg_read(uint32_t addr);
extern char     devdbg_load[];
__asm__(
    "  .text\n"
    "  .balign 4\n"
    "  .globl devdbg_read\n"
    "  .type devdbg_read, @function\n"
    "devdbg_read:\n"
    "  .option push\n"
    "  .option norvc\n"
    "  mv a4, a0\n"
    "  .globl devdbg_load\n"
    "devdbg_load:\n"
    "  lw a5, 0(a4)\n"
    "  mv a0, a5\n"
    "  ret\n"
    "  .option pop\n"
    "  .size devdbg_read, . - devdbg_read\n");

static inline uint32_t hart_index(void) {
  uint32_t h;
  __asm__ volatile("mv %0, tp" : "=r"(h));
  return h;
}

int main(void) {
  const volatile struct top_args *a = (const volatile struct top_args *)TOP_ARGS;
  uint32_t         h = hart_index();
  uint32_t         bad = 0;
  struct top_mbox *mb;
  if (a->magic != TOP_ARGS_MAGIC || h >= a->nharts) {
    for (;;) __asm__ volatile("wfi");
  }
  mb = (struct top_mbox *)a->mbox + h;
  top_wr32(DEVDBG_MARK(h), (uint32_t)devdbg_load);
  for (uint32_t i = 0; i < DEVDBG_ROUNDS; i++) {
    uint32_t v;
    for (volatile uint32_t d = 0; d < (i % 8u); d++) {
    }
    v = devdbg_read(DEVCNT(h));
    if (v == 0) {
      skipped[h]++;
    } else {
      if (v < DEVCNT_SEEN) seen[h][v]++;
      if (v > last_value[h]) last_value[h] = v;
    }
  }
  for (uint32_t v = 1; v <= last_value[h] && v < DEVCNT_SEEN; v++) {
    if (seen[h][v] != 1) bad++;
  }
  if (last_value[h] >= DEVCNT_SEEN) bad++;
  mb->pad[1] = skipped[h];
  mb->result = (bad == 0) ? (DEVCNT_PASS | last_value[h]) : (DEVCNT_FAIL | bad);
  mb->done   = TOP_DONE(h);
  for (;;) __asm__ volatile("wfi");
}
