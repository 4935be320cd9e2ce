/* Compute hart: interrupts and WFI through the testbench interrupt register of this hart
 * (IDSCP_TB_IRQ + 4 * hart; bit 3 is the hand-over line, cause 17). Same sequence as
 * ctrl_irq.S: software, timer (vectored, from WFI), external with MIE = 0 (WFI wakes without a
 * trap), hand-over, masking by mie, and user mode taking an interrupt with MIE = 0. */
#include "ctrl_irq.S"
