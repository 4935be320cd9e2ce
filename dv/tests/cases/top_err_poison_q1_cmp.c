/* top_err_poison for QEMU, hart 1: the compute part of top_err_poison with qemu_hart = 1
 * (see top_err_cmp.h), compared with compute hart 1's CRC32 records by
 * dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 1u
#include "top_err_poison_cmp.c"
