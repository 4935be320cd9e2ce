/* Idaho-SCP whole-complex error tests (top_err_*): definitions shared by the control-core and
 * compute parts. Layout of the public DTCM from the mailbox base (top_common.h): mailboxes
 * (16 bytes per hart), the compute harts' result blocks at ERR_RES_OFF, the testbench's reply
 * word at ERR_REPLY_OFF (tb_top_errors.svh), test words from 0x200.
 */
#ifndef TOP_ERR_COMMON_H
#define TOP_ERR_COMMON_H

#include <stdint.h>

#define ERR_RES_OFF     0x40u
#define ERR_REPLY_OFF   0x100u
#define ERR_GO_OFF      0x80u         /* top_err_rf: two go flags per hart */
#define ERR_READY(n)    (0x5EAD0000u | (uint32_t)(n))
#define ERR_POISON_WORD 0x80050008u  /* memory-window word whose read beat is poisoned */
#define ERR_POISON_DATA 0x13572468u
#define ERR_DC_LINE     0x80060FE0u  /* read first by hart 0 in top_err_cache; the last line of
                                      * its 4 KB page, so its miss starts no prefetch */
#define ERR_CTQ_WORDS   4u           /* top_err_ctq: words of the hand-over */
#define ERR_CTQ_WORD(i) (0xC0DE0000u ^ (0x01010101u * ((uint32_t)(i) + 1u)))
#define ERR_DC_WORD(i)  (0x01234567u * ((uint32_t)(i) + 1u))

struct err_res {
  volatile uint32_t traps;   /* traps taken by the hart */
  volatile uint32_t mcause;  /* of the last trap */
  volatile uint32_t mtval;   /* of the last trap */
  volatile uint32_t value;   /* test-specific */
};

#endif
