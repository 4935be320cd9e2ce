/* Compute hart: the RV32I/M/C checks of ctrl_mul.S, run on a compute hart. */
#include "ctrl_mul.S"
