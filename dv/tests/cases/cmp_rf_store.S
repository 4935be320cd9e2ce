/* Compute hart: register-parity workload, x10 read as store data
 * (see cmp_rf_use.inc). */
#define RF_USE_STORE
#include "cmp_rf_use.inc"
