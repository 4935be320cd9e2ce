/* top_dbg for QEMU, hart 3: the compute part of top_dbg with qemu_hart = 3 (see
 * top_dbg_cmp.c), compared with compute hart 3's kernel records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 3u
#include "top_dbg_cmp.c"
