/* Compute hart: the RV32I/M/C checks of ctrl_illegal.S, run on a compute hart. */
#include "ctrl_illegal.S"
