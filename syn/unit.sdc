# Idaho-SCP timing constraints for one unit synthesized alone (asap7: times in picoseconds).
# Every unit runs on clk_core (port clk_i) at 400 MHz. Each other port has a delay of 30 % of
# the period against clk_core, the budget the top-level constraints give the complex's ports,
# so that a unit's port-to-flop logic is held to the same share of the cycle.

set clk_period  2500
set io_fraction 0.3

create_clock -name clk_core -period $clk_period [get_ports clk_i]

set unit_inputs [delete_from_list [all_inputs] [get_ports clk_i]]

set_input_delay  [expr {$io_fraction * $clk_period}] -clock clk_core $unit_inputs
set_output_delay [expr {$io_fraction * $clk_period}] -clock clk_core [all_outputs]

# Exception: the compute and control cores' retirement trace ports (trace_*) feed only the
# testbench's commit comparison; the complex's top level leaves them unconnected, so synthesis of
# the top removes their logic. A unit run therefore does not time paths that end at them.
set trace_ports [get_ports -quiet trace_*]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}
