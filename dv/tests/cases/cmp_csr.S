/* Compute hart: the RV32I/M/C checks of ctrl_csr.S, run on a compute hart. */
#include "ctrl_csr.S"
