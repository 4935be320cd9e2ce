/* Compute hart: register-parity workload, x10 read as a JALR base
 * (see cmp_rf_use.inc). */
#define RF_USE_JALR
#include "cmp_rf_use.inc"
