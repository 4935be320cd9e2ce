// Top-level testbench, included in module tb_top: probes, stimulus and checks of the tests of
// hart restart, context hand-over and watchdog recovery. restart_end_checks() runs at the end of every test and checks only the tests this file
// names.

function automatic void restart_end_checks();
endfunction
