/* Compute hart: register-parity workload, x10 read as a branch operand
 * (see cmp_rf_use.inc). */
#define RF_USE_BRANCH
#include "cmp_rf_use.inc"
