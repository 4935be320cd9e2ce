/* Compute hart: the RV32I/M/C checks of ctrl_ldst.S, run on a compute hart. */
#include "ctrl_ldst.S"
