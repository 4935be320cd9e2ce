/* Compute hart: the RV32I/M/C checks of ctrl_shift.S, run on a compute hart. */
#include "ctrl_shift.S"
