/* Compute hart: the RV32I/M/C checks of ctrl_alu.S, run on a compute hart. */
#include "ctrl_alu.S"
