# Idaho-SCP timing constraints (asap7: times in picoseconds).
# clk_core 400 MHz and clk_aon 100 MHz are asynchronous; every crossing between them passes
# through the synchronizer cells, so the two clock groups are declared asynchronous instead of
# listing false paths. Every port has a delay against its own clock (30 % of the period).

set core_period 2500
set aon_period  10000
set io_fraction 0.3

create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_aon  -period $aon_period  [get_ports clk_aon_i]
set_clock_groups -asynchronous -group {clk_core} -group {clk_aon}

set aon_inputs  [get_ports {rst_aon_ni}]
set aon_outputs [get_ports {sys_reset_req_o}]
set clock_ports [get_ports {clk_core_i clk_aon_i}]

set core_inputs  [all_inputs]
set core_inputs  [delete_from_list $core_inputs $clock_ports]
set core_inputs  [delete_from_list $core_inputs $aon_inputs]
set core_outputs [delete_from_list [all_outputs] $aon_outputs]

set_input_delay  [expr {$io_fraction * $core_period}] -clock clk_core $core_inputs
set_output_delay [expr {$io_fraction * $core_period}] -clock clk_core $core_outputs
set_input_delay  [expr {$io_fraction * $aon_period}]  -clock clk_aon  $aon_inputs
set_output_delay [expr {$io_fraction * $aon_period}]  -clock clk_aon  $aon_outputs
