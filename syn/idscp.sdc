# Idaho-SCP timing constraints (asap7: times in picoseconds).
# clk_core 400 MHz and clk_aon 100 MHz are asynchronous; every crossing between them passes
# through the synchronizer and handshake cells and is constrained in the section "Clock-domain
# crossings" below. Every port has a maximum and a minimum delay against its own clock, a
# driving cell (inputs) and a load (outputs): section "Ports" below.

set core_period 2500
set aon_period  10000
set io_fraction 0.3

create_clock -name clk_core -period $core_period [get_ports clk_core_i]
create_clock -name clk_aon  -period $aon_period  [get_ports clk_aon_i]

set aon_inputs  [get_ports {rst_aon_ni mtime_tick_i}]
set aon_outputs [get_ports {sys_reset_req_o}]
set clock_ports [get_ports {clk_core_i clk_aon_i}]

set core_inputs  [all_inputs]
set core_inputs  [delete_from_list $core_inputs $clock_ports]
set core_inputs  [delete_from_list $core_inputs $aon_inputs]
set core_outputs [delete_from_list [all_outputs] $aon_outputs]

# Margins for clock jitter and skew not modelled before clock-tree synthesis (setup) and for
# skew after it (hold), and the slow corner's transition limit, as in syn/unit.sdc.
set_clock_uncertainty -setup 50 [get_clocks {clk_core clk_aon}]
set_clock_uncertainty -hold  10 [get_clocks {clk_core clk_aon}]
set_max_transition 320 [current_design]

# test_mode_i bypasses the reset synchronizers for scan test; in functional mode it is tied
# low, and only the functional mode is timed. scan_en_i is reserved (no scan is inserted).
set_case_analysis 0 [get_ports test_mode_i]
set core_inputs  [delete_from_list $core_inputs [get_ports test_mode_i]]

# Asynchronous inputs keep the port delay: the resets are released through the reset
# synchronizers and timed for recovery and removal after clock-tree synthesis; irq_src_i and
# ctrl_fetch_en_i reach a two-flop synchronizer first (idscp_sync_2ff), and the port delay
# bounds the path to its first flop like any input; boot_addr_i is a strap, stable while the
# core leaves reset. No input is exempted.
#
# Ports. Maximum delays (setup): the neighbour's share of the cycle, 30 % of the period of the
# port's clock on each side of the boundary, so that the complex's own port-to-flop and
# flop-to-port logic fits in the remaining 70 %. Minimum delays (hold) are separate, the
# fastest a neighbour can really be: an input may change right at the clock edge (a neighbour's
# flop with no logic behind it, on a clock that arrives earlier than ours), so its minimum
# delay is 0; an output must hold its value for the receiving flop's hold time after the edge
# (under 10 ps in the asap7 flop models at the fast corner) plus the skew between the two
# blocks' clock trees, which the SoC's clock tree keeps within 40 ps: 50 ps, a minimum output
# delay of -50. Driving cell: every input is driven by an asap7 BUFx2 (the neighbour's output
# stage, the flow's own driver cell for synthesis), so an input's transition and the load of
# its fan-out are timed. Load: every output drives 4 fF, the input pins of about four BUFx2
# (0.5 fF each) plus the wire to them, the load the flow's synthesis step assumes per output.
set io_min_input_delay  0
set io_output_hold      50
set io_driving_cell     BUFx2_ASAP7_75t_R
set io_load             4

set_input_delay  -max [expr {$io_fraction * $core_period}] -clock clk_core $core_inputs
set_input_delay  -min $io_min_input_delay                  -clock clk_core $core_inputs
set_output_delay -max [expr {$io_fraction * $core_period}] -clock clk_core $core_outputs
set_output_delay -min [expr {-$io_output_hold}]            -clock clk_core $core_outputs
set_input_delay  -max [expr {$io_fraction * $aon_period}]  -clock clk_aon  $aon_inputs
set_input_delay  -min $io_min_input_delay                  -clock clk_aon  $aon_inputs
set_output_delay -max [expr {$io_fraction * $aon_period}]  -clock clk_aon  $aon_outputs
set_output_delay -min [expr {-$io_output_hold}]            -clock clk_aon  $aon_outputs
set_driving_cell -lib_cell $io_driving_cell -pin Y \
  [delete_from_list [all_inputs] $clock_ports]
set_load $io_load [all_outputs]

# ------------------------------------------------------------------------------------------------
# Clock-domain crossings
#
# The paths between clk_core and clk_aon are those into the first flop (sync_meta_q) of each
# idscp_sync_2ff (the request and acknowledge levels of idscp_cdc_handshake, the pulse level of
# idscp_pulse_sync, the watchdog's status levels) and the held data bus of each
# idscp_cdc_handshake (src_data_q into the destination's logic). The clocks are not declared
# as asynchronous groups: a clock group would override the max-delay bounds below, which the
# handshake data buses need.
#
# Setup: every crossing path is bounded to one clk_core period, measured without clock latency,
# so that the bound is a data-path limit that holds before and after clock-tree synthesis.
# Reason for the data buses: the destination uses a handshake's data no earlier than two of its
# own edges after the request level reaches the first synchronizer flop (two flops, then the
# register that samples dst_valid_o), that is at least one clk_core period (2,500 ps) and, into
# clk_aon, at least 10,000 ps after the request flop; a data path shorter than one clk_core
# period therefore settles before it is used, whatever the phase of the two clocks. The same
# bound on the request and acknowledge paths keeps the skew between a request level and its
# data bus below one clk_core period, so the data never lags its request by a sampling edge.
# Reason for the level synchronizers: the bound limits the crossing latency to the two to three
# destination edges that the unit pages state and leaves a resolution time of nearly a full
# destination period to sync_meta_q.
# Hold: the synchronizers accept a value that changes at any time, so no hold relation exists
# between the two clocks; hold is not checked across them.
set cdc_max_delay $core_period

set_max_delay $cdc_max_delay -ignore_clock_latency \
  -from [get_clocks clk_core] -to [get_clocks clk_aon]
set_max_delay $cdc_max_delay -ignore_clock_latency \
  -from [get_clocks clk_aon] -to [get_clocks clk_core]
set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_aon]
set_false_path -hold -from [get_clocks clk_aon] -to [get_clocks clk_core]

# The always-on inputs need no exception: rst_aon_ni reaches only the clk_aon flops of the
# always-on reset synchronizer (its bypass is removed by the case analysis of test_mode_i) and
# mtime_tick_i only the clk_aon flop of its pulse synchronizer. clk_core logic sees the
# always-on reset only from flops: the watchdog's interface reset cell (idscp_rdc_sync) takes
# the synchronized always-on reset at the asynchronous reset of its own reset synchronizer
# (a clk_aon-to-clk_core path, within the bound above) and gives clk_core a reset asserted and
# released on clk_core edges.
