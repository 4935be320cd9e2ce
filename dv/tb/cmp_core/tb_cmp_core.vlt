`verilator_config
// Testbench-only waiver: the register-file valid-bit tests (test_cmp_rf_inject.svh) write one
// copy of one hart's valid vector from the testbench (an upset of that flop), which counts as
// a second writer of that always_ff variable; in the design each flop has one driver.
lint_off -rule MULTIDRIVEN -file "*/rtl/cmp/idscp_cmp_rf_bank.sv" -match "*valid*_q*"
