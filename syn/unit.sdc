# Idaho-SCP timing constraints for one unit laid out or synthesized alone (asap7: times in
# picoseconds). One file serves every unit: it finds the unit's clock ports by name and fails
# when it cannot constrain the unit.
#
# Clocks: the core clock port is clk_i or clk_core_i (clk_core, 400 MHz); a unit with a
# clk_aon_i port (the watchdog) also gets clk_aon (100 MHz). Any other input whose name starts
# with clk_ is an error. Every other port has a maximum delay of 30 % of the period against the
# clock of its domain, the budget the top-level constraints give the complex's ports, so that a
# unit's port-to-flop logic is held to the same share of the cycle, and a minimum delay, a
# driving cell and a load as in the top-level constraints (section "Ports" below).

set core_period 2500
set aon_period  10000
set io_fraction 0.3

# Margins for clock jitter and skew not modelled before clock-tree synthesis (setup), and for
# skew after it (hold); transition limit at the slow corner, so that an unbuffered net with a
# large load is reported and buffered rather than passed on as a slow edge.
set setup_uncertainty 50
set hold_uncertainty  10
set max_transition    320

set core_clk_ports [get_ports -quiet {clk_i clk_core_i}]
if {[llength $core_clk_ports] != 1} {
  error "unit.sdc: the unit needs exactly one core clock port (clk_i or clk_core_i)"
}
set aon_clk_ports [get_ports -quiet clk_aon_i]
set clock_ports   [concat $core_clk_ports $aon_clk_ports]
foreach port [get_ports -quiet clk_*] {
  if {[lsearch -exact $clock_ports $port] < 0} {
    error "unit.sdc: clock-like port [get_full_name $port] has no clock definition"
  }
}

create_clock -name clk_core -period $core_period $core_clk_ports
set clocks [get_clocks clk_core]
if {[llength $aon_clk_ports] > 0} {
  create_clock -name clk_aon -period $aon_period $aon_clk_ports
  set clocks [get_clocks {clk_core clk_aon}]
}
set_clock_uncertainty -setup $setup_uncertainty $clocks
set_clock_uncertainty -hold  $hold_uncertainty  $clocks
set_max_transition $max_transition [current_design]

# test_mode_i bypasses the reset synchronizers for scan test; in functional mode it is tied
# low, and only the functional mode is timed.
set test_ports [get_ports -quiet test_mode_i]
if {[llength $test_ports] > 0} {
  set_case_analysis 0 $test_ports
}

# Ports of the always-on domain: its reset and the timebase tick in, the system reset request
# and the synchronized always-on reset (of the top level's own cells) out.
set aon_inputs  [get_ports -quiet {rst_aon_ni mtime_tick_i}]
set aon_outputs [get_ports -quiet {sys_reset_req_o rst_aon_no}]

set core_inputs  [delete_from_list [all_inputs] $clock_ports]
set core_inputs  [delete_from_list $core_inputs $aon_inputs]
set core_inputs  [delete_from_list $core_inputs $test_ports]
set core_outputs [delete_from_list [all_outputs] $aon_outputs]

# Ports. Maximum delays (setup): 30 % of the period of the port's clock. Minimum delays
# (hold), the fastest a neighbouring unit can really be: an input may change right at the
# clock edge (a neighbour's flop with nothing behind it, on a clock that arrives earlier), so
# its minimum delay is 0; an output must hold for the receiving flop's hold time (under 10 ps
# in the asap7 flop models at the fast corner) plus the skew between the two units' clock
# trees (up to 40 ps before the units share one tree): 50 ps, a minimum output delay of -50.
# Driving cell: an asap7 BUFx2 on every input (a neighbour's output stage, the flow's driver
# cell for synthesis). Load: 4 fF on every output, about four BUFx2 inputs (0.5 fF each) and
# the wire to them, the load the flow's synthesis step assumes per output.
set io_min_input_delay 0
set io_output_hold     50
set io_driving_cell    BUFx2_ASAP7_75t_R
set io_load            4

# Reference of the port delays: the unit shares the complex's clock tree with its neighbours,
# so a neighbour's flop and the unit's own flops see the clock edge at about the same time
# (the skew between them is in the 50 ps output hold above). The port delays are therefore
# taken against the clock's arrival at one of the unit's own flops (-reference_pin): before
# clock-tree synthesis that is the ideal edge, after it the propagated insertion delay, which a
# delay against the ideal edge would compare with an edge that no flop of the unit sees (every
# input path into a flop would show a hold violation of the whole insertion delay). A unit
# without a core-clock flop keeps the ideal edge.
set core_ref_pins [all_registers -clock clk_core -clock_pins]
set core_ref_args {}
if {[llength $core_ref_pins] > 0} {
  set core_ref_args [list -reference_pin [lindex $core_ref_pins 0]]
}

set_input_delay  -max [expr {$io_fraction * $core_period}] -clock clk_core {*}$core_ref_args \
  $core_inputs
set_input_delay  -min $io_min_input_delay                  -clock clk_core {*}$core_ref_args \
  $core_inputs
set_output_delay -max [expr {$io_fraction * $core_period}] -clock clk_core {*}$core_ref_args \
  $core_outputs
set_output_delay -min [expr {-$io_output_hold}]            -clock clk_core {*}$core_ref_args \
  $core_outputs
if {[llength $aon_clk_ports] > 0} {
  set_input_delay  -max [expr {$io_fraction * $aon_period}] -clock clk_aon $aon_inputs
  set_input_delay  -min $io_min_input_delay                 -clock clk_aon $aon_inputs
  set_output_delay -max [expr {$io_fraction * $aon_period}] -clock clk_aon $aon_outputs
  set_output_delay -min [expr {-$io_output_hold}]           -clock clk_aon $aon_outputs
} elseif {[llength $aon_inputs] + [llength $aon_outputs] > 0} {
  error "unit.sdc: always-on ports without a clk_aon_i port"
}
# Exception: hold is not checked from an input port to an output port. Such a path runs from
# a flop of one neighbour through this unit to a flop of another; the launching neighbour's
# own output delay (the 50 ps minimum above) already keeps its data until 50 ps after its clock
# edge, which covers the capturing flop's hold time and the skew between the two, so the path
# through this unit needs no delay of its own. Checking it against the minimum input delay of
# 0 would ask every feedthrough (a multiplexer of responses) for the whole 50 ps again.
# Setup is checked on these paths like on any other.
set_false_path -hold -from $core_inputs -to $core_outputs

set_driving_cell -lib_cell $io_driving_cell -pin Y [delete_from_list [all_inputs] $clock_ports]
set_load $io_load [all_outputs]

# Asynchronous inputs. The resets (rst_ni, rst_core_ni, rst_aon_ni, rst_tmr_ni) assert
# asynchronously and are released synchronously by the reset synchronizers at the top level;
# within a unit they are timed as data inputs with the port budget, so that their release
# meets recovery and removal at the unit's flops once the layout flow has buffered the reset
# trees (syn/pre_cts.tcl keeps recovery and removal out of the repair steps before clock-tree
# synthesis only). The interrupt sources of the interrupt controller (irq_src_i) and the
# control core's fetch enable reach a two-flop synchronizer first (idscp_sync_2ff), which
# accepts a level that changes at any time; they keep the port delay, which bounds the path to
# the first synchronizer flop like any other input. The boot address (boot_addr_i) is a strap
# that is stable while the core leaves reset; it too keeps the port delay. No input is exempted.

# Clock-domain crossings of a unit with both clocks: the same rule as the top-level constraints
# (every crossing passes through the synchronizer and handshake cells, bounded to one clk_core
# period without clock latency; hold is not checked across the two asynchronous clocks, since
# the synchronizers accept a value that changes at any time).
if {[llength $aon_clk_ports] > 0} {
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_core] -to [get_clocks clk_aon]
  set_max_delay $core_period -ignore_clock_latency \
    -from [get_clocks clk_aon] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_aon]
  set_false_path -hold -from [get_clocks clk_aon] -to [get_clocks clk_core]
  # Exception: the always-on reset input reaches clk_core flops only at the asynchronous reset
  # of the watchdog's interface reset synchronizer (in idscp_rdc_sync), which takes an assertion
  # at any time and re-times the release on clk_core; every other clk_core flop sees that reset
  # only as the cell's flop outputs. The input delay is stated against clk_aon, so a bound into
  # clk_core would compare unrelated edges.
  # The timebase tick enters the clk_aon flop of its pulse synchronizer only, so the exception
  # removes no path of it.
  set_false_path -from $aon_inputs -to [get_clocks clk_core]
}

# Exception: the compute and control cores' retirement trace ports (trace_*) feed only the
# testbench's commit comparison; the complex's top level leaves them unconnected, so synthesis of
# the top removes their logic. A unit run therefore does not time paths that end at them.
set trace_ports [get_ports -quiet trace_*]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}
