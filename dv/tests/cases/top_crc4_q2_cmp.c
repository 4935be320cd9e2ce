/* top_crc4 for QEMU, hart 2: the compute part of top_crc4 with the hart fixed to 2 (see
 * top_cmp_crc.h), compared with compute hart 2's records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 2
#include "top_cmp_crc.h"
