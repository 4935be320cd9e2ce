/* top_err_poison for QEMU, hart 2: the compute part of top_err_poison with qemu_hart = 2
 * (see top_err_cmp.h), compared with compute hart 2's CRC32 records by
 * dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 2u
#include "top_err_poison_cmp.c"
