/* top_crc4 for QEMU, hart 1: the compute part of top_crc4 with the hart fixed to 1 (see
 * top_cmp_crc.h), compared with compute hart 1's records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 1
#include "top_cmp_crc.h"
