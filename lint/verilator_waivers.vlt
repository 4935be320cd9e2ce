`verilator_config
// Waivers for Verilator -Wall on the RTL. Each waiver names one rule and the files it covers,
// with its reason.

// Shared packages define the constants of every unit and configuration; a configuration or a
// unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
