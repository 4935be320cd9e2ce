`verilator_config
// Testbench-only waiver: the valid-bit tests (test_cmp_rf_inject.svh) force and release the
// whole valid vector of one hart's register file, which Verilator counts as a second writer of
// that always_ff variable; in the design the flop has one driver.
lint_off -rule MULTIDRIVEN -file "*/rtl/cmp/idscp_cmp_regfile.sv" -match "*valid*_q*"
