/* Compute hart: register-parity workload, x10 read as a forwarded value only
 * (see cmp_rf_use.inc). */
#define RF_USE_FWD
#include "cmp_rf_use.inc"
