/* Idaho-SCP whole-complex programs of hart restart, context hand-over and watchdog recovery
 * (top_rst_*): conventions shared by the control-core parts and the compute part
 * (top_rst_cmp.c), on top of top_common.h.
 *
 * Argument block: struct rst_args at TOP_ARGS (struct top_args first, then the restart
 * parameters), written by the control core before it releases any hart and never changed
 * afterwards (the compute harts read it through the data cache, which does not snoop).
 * Mailboxes: struct top_mbox per hart as in top_common.h, with pad[0] the hart's start count
 * (incremented at every start, after done is cleared); then, 0x40 bytes further, struct
 * rst_info per hart (entry address of the context path, context starts with every checked
 * register right, context starts with a wrong register, access faults taken); pad[1] of the
 * mailbox is the address of rst_bench_entry, which needs no register from a context.
 * Context: 32 words, x1 to x31 then the restart pc (the register loader's order, context
 * transfer queue page, "Register loader"). The control core sets tp (x4) to the hart index,
 * a0 (x10) to RST_FROM_CTX and s2 to s11 (x18 to x27) to rst_ctx_value(reg, hart); the entry
 * (rst_ctx_entry in top_rst_cmp.c) checks s2 to s11 before it touches them.
 */
#ifndef TOP_RST_H
#define TOP_RST_H

#include "top_common.h"

#define RST_CTX_WORDS   32u
#define RST_CTX_MAGIC   0x5EED0000u
#define RST_FROM_CTX    0x0C7Cu
#define RST_NO_HANG     0xFFu
#define RST_INFO_OFF    0x40u
#define RST_CHUNK       64u   /* bytes of CRC32 between two heartbeats */
#define RST_DBG_HALT    0x40000040u  /* testbench: debug HALT of the hart index stored */
#define RST_BENCH_PC    0x40000044u  /* testbench: restart pc of the next measurement */

#ifndef __ASSEMBLER__
#include <stdint.h>

struct rst_args {
  struct top_args base;
  uint32_t passes;     /* CRC32 passes over the buffer (all must agree) */
  uint32_t hang_hart;  /* this hart stops its heartbeat after one pass (RST_NO_HANG: none) */
  uint32_t beat;       /* nonzero: heartbeat to the watchdog every RST_CHUNK bytes */
  uint32_t fault_hart; /* this hart tries the forbidden queue accesses first */
  uint32_t stream;     /* nonzero: harts other than 0 first stream TOP_STREAM passes */
  uint32_t sw_rx;      /* nonzero: the harts take software hand-overs (cause 17) */
};

/* Software delivery state of one hart, RST_SW_OFF bytes past the mailboxes: len is written by
 * the control core before each hand-over; the hart's hand-over handler adds every popped word
 * into sum (sum = sum * 33 + word) and count, and once count reaches len it writes result and
 * increments completed, then acknowledges. aborted counts the hand-overs it found ABORTED. */
struct rst_sw {
  volatile uint32_t len;
  volatile uint32_t sum;
  volatile uint32_t count;
  volatile uint32_t aborted;
  volatile uint32_t result;
  volatile uint32_t completed;
  uint32_t          pad[2];
};
#define RST_SW_OFF 0x80u

struct rst_info {
  volatile uint32_t entry;
  volatile uint32_t ctx_ok;
  volatile uint32_t ctx_bad;
  volatile uint32_t faults;
};

/* Value of register x<reg> in the context of hart <hart>. */
static inline uint32_t rst_ctx_value(uint32_t reg, uint32_t hart) {
  return RST_CTX_MAGIC + (reg << 8) + hart;
}
#endif
#endif
