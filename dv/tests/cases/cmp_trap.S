/* Compute hart: the RV32I/M/C checks of ctrl_trap.S, run on a compute hart. */
#include "ctrl_trap.S"
