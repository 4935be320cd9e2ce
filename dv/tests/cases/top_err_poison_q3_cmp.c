/* top_err_poison for QEMU, hart 3: the compute part of top_err_poison with qemu_hart = 3
 * (see top_err_cmp.h), compared with compute hart 3's CRC32 records by
 * dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 3u
#include "top_err_poison_cmp.c"
