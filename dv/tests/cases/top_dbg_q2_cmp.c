/* top_dbg for QEMU, hart 2: the compute part of top_dbg with qemu_hart = 2 (see
 * top_dbg_cmp.c), compared with compute hart 2's kernel records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 2u
#include "top_dbg_cmp.c"
