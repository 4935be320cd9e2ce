/* Compute hart: memory-window (cached) and device-window (uncached, performed once) accesses
 * of every size and AXI4 read errors; see ctrl_axi.S. */
#include "ctrl_axi.S"
