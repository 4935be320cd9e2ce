/* Compute hart: the RV32I/M/C checks of ctrl_branch.S, run on a compute hart. */
#include "ctrl_branch.S"
