/* top_dbg for QEMU, hart 1: the compute part of top_dbg with qemu_hart = 1 (see
 * top_dbg_cmp.c), compared with compute hart 1's kernel records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 1u
#include "top_dbg_cmp.c"
