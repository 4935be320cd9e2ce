/* Compute hart: the RV32I/M/C checks of ctrl_rvc.S, run on a compute hart. */
#include "ctrl_rvc.S"
