/* Idaho-SCP whole-complex program top_rst_pc: the start pc of a hart after each kind of
 * release (the hart run controller page, "Restart sequence"). Shared by the control-core part
 * (top_rst_pc_ctrl.c) and the compute part (top_rst_pc_cmp.c), on top of top_common.h.
 * Mailbox of hart h (struct top_mbox): result is the word each start stores, pad[0] the
 * count of starts at HART_BOOT_PC, pad[1] the address of the restart entry.
 */
#ifndef TOP_RST_PC_H
#define TOP_RST_PC_H

#include "top_common.h"

#define RST_PC_BOOT_WORD    0xA  /* stored by a start at HART_BOOT_PC */
#define RST_PC_RESTART_WORD 0xB  /* stored by a start at the restart entry */

#define RST_PC_STR2(x) #x
#define RST_PC_STR(x)  RST_PC_STR2(x)

#endif
