/* Compute hart: the checks of ctrl_misaligned.S, run on a compute hart. */
#include "ctrl_misaligned.S"
