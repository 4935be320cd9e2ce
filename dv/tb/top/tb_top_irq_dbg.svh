// Top-level testbench, included in module tb_top: probes, stimulus and checks of the tests of
// interrupts and the debug module. irq_dbg_end_checks() runs at the end of every test and checks only the tests this file
// names.

function automatic void irq_dbg_end_checks();
endfunction
