/* top_seu, compute part: every released hart runs the table-driven CRC32 on its own buffer
 * (see top_cmp_crc.h). */
#include "top_cmp_crc.h"
