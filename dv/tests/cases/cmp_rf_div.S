/* Compute hart: register-parity workload, x10 read as a divisor
 * (see cmp_rf_use.inc). */
#define RF_USE_DIV
#include "cmp_rf_use.inc"
