/* top_crc4 for QEMU, hart 3: the compute part of top_crc4 with the hart fixed to 3 (see
 * top_cmp_crc.h), compared with compute hart 3's records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 3
#include "top_cmp_crc.h"
