/* top_demo, compute part: hart 0 runs the table-driven CRC32 (see top_cmp_crc.h). */
#include "top_cmp_crc.h"
