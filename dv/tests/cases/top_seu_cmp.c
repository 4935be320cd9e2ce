/* top_seu, compute part: the compute part of the hart restart programs (top_rst_cmp.c), which
 * top_seu_ctrl.c configures through the argument block: every hart runs SEU_PASSES passes of
 * the table-driven CRC32 over its own buffer with a heartbeat every RST_CHUNK bytes, reports
 * its result and waits; a restart with a context enters at rst_ctx_entry and redoes the work.
 */
#include "top_rst_cmp.c"
