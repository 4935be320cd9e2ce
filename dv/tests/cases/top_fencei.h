/* Idaho-SCP whole-complex program top_fencei: the words shared by its control-core part and its
 * compute part, on top of top_common.h. Hart 0 runs a two-instruction function from a code
 * buffer in the memory window (cacheable: its fetches go through the instruction cache), with
 * the code rewritten before each round:
 * - rounds 0 to FI_FENCEI_ROUNDS - 1: the hart rewrites the buffer with its own stores and
 *   executes FENCE.I before the call;
 * - the rounds after: the control core rewrites the buffer over its uncached AXI4 path and
 *   invalidates the instruction cache through system control's ICACHE_CTRL.INV; the hart
 *   executes no FENCE.I in these rounds.
 * In each round the function is "addi a0, zero, FI_VALUE(r); jalr zero, 0(ra)", so the call
 * returns the value written for that round only if the hart fetched the new code.
 * Words (DTCM, FI_OFF bytes past the mailboxes, outside the control core's private window):
 */
#ifndef TOP_FENCEI_H
#define TOP_FENCEI_H

#include "top_common.h"

#define FI_OFF           0x100u
#define FI_BUF(mbox)     ((mbox) + FI_OFF)         /* hart: address of the code buffer */
#define FI_REQ(mbox)     ((mbox) + FI_OFF + 0x4u)  /* hart: round + 1 it waits for */
#define FI_ACK(mbox)     ((mbox) + FI_OFF + 0x8u)  /* control core: round + 1 rewritten */
#define FI_GOT(mbox, r)  ((mbox) + FI_OFF + 0x20u + 4u * (uint32_t)(r))  /* value returned */
#define FI_FENCEI_ROUNDS 4u
#define FI_ROUNDS        8u
#define FI_VALUE(r)      (0x101u + 0xD3u * (uint32_t)(r))  /* below 2048: an addi immediate */
#define FI_ADDI_A0(v)    (((uint32_t)(v) << 20) | 0x00000513u)  /* addi a0, zero, v */
#define FI_RET           0x00008067u                            /* jalr zero, 0(ra) */

#define FI_ERR_VALUE     40  /* a round returned another value than the one written */
#define FI_ERR_INV       41  /* ICACHE_CTRL.BUSY did not fall */
#define FI_ERR_WRITE     42  /* the control core's write of the buffer did not read back */

#endif
