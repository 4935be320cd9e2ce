/* top_err_cache for QEMU, hart 0: the compute part of top_err_cache with qemu_hart = 0 (see
 * top_err_cmp.h), compared with compute hart 0's CRC32 records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 0u
#include "top_err_cache_cmp.c"
