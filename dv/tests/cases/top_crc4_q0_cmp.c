/* top_crc4 for QEMU, hart 0: the compute part of top_crc4 with the hart fixed to 0 (see
 * top_cmp_crc.h), compared with compute hart 0's records by dv/scripts/qemu_compare.py. */
#define TOP_QEMU_HART 0
#include "top_cmp_crc.h"
