/* Idaho-SCP whole-complex program top_dtcm64 (8-byte DTCM accesses of a compute hart while the
 * control core writes the same block): the layout shared by the control-core part, the compute
 * part and the testbench (dv/tb/top/tb_top_dtcm64.svh), on top of top_common.h.
 *
 * Blocks (DTCM, inside the shared block past the control core's private window, whose loads
 * the retirement comparison takes from the design):
 *   DT_SHARED_OFF  the control core writes word 0 = k, then word 1 = ~k, for k = 1, 2, ...;
 *                  memory therefore only ever holds (k, ~k) or (k, ~(k - 1));
 *   DT_OWN_OFF     hart 0 writes (i, ~i ^ DT_OWN_XOR) with one SD and reads it back with LD.
 * Mailbox of hart 0: result = torn block reads (neither state), pad[0] = reads of the state
 * between the control core's two word writes, pad[1] = SD read-back mismatches.
 */
#ifndef TOP_DTCM64_H
#define TOP_DTCM64_H

#include "top_common.h"

#define DT_SHARED_OFF 0x1E0u
#define DT_OWN_OFF    0x1E8u
#define DT_OWN_XOR    0x5A5A5A5Au
#define DT_LOOPS      1500u     /* block reads of hart 0 */
#define DT_WRITE_MIN  100u      /* pairs the control core must have written meanwhile */
#define DT_WRITE_LIMIT 2000000u

#define DT_ERR_TORN   40  /* a block read returned half of a pair update */
#define DT_ERR_SD     41  /* an SD did not read back with LD */
#define DT_ERR_FEW    42  /* the control core wrote too few pairs during the reads */

#endif
