/* Compute hart: the RV32I/M/C checks of ctrl_jump.S, run on a compute hart. */
#include "ctrl_jump.S"
