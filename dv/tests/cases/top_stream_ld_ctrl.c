/* top_stream_ld, control-core part: the same sequence as top_stream's (top_stream_ctrl.c):
 * release every compute hart of the configuration to run the register-pair stream kernel
 * (top_stream_ld_cmp.c), wait for each hart's mailbox and print the sums. The testbench
 * checks each sum against its own memory model and measures the read bandwidth.
 */
#include "top_stream_ctrl.c"
