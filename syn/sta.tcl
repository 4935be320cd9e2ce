# Idaho-SCP: setup timing of a synthesized netlist at the slow corner (WC) with OpenSTA.
#
# Run by syn/synth.mk through the OpenROAD flow's `make run`, whose environment gives the
# netlist (RESULTS_DIR), the slow-corner libraries with the RAM macros (WC_LIB_FILES), the
# design name and the SDC file; IDSCP_TIMING_RPT names the report. Before placement the
# netlist has ideal clocks and unbuffered reset nets, so only data pins are timed here
# (recovery and removal checks of the asynchronous resets are left to the layout flow, which
# buffers the reset trees). Hold is not reported before clock tree synthesis.

foreach lib $::env(WC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

set rpt $::env(IDSCP_TIMING_RPT)
set fh [open $rpt w]
puts $fh "Design $::env(DESIGN_NAME), variant $::env(FLOW_VARIANT), corner WC (slow), OpenSTA"
puts $fh "Netlist $::env(RESULTS_DIR)/1_2_yosys.v"
puts $fh "Constraints $::env(SDC_FILE)"
close $fh

# Starts a report section; syn/report.py checks that every section is present.
proc section { name } {
  set fh [open $::rpt a]
  puts $fh "\n== $name"
  close $fh
}

section "Worst setup slack (ps)"
report_worst_slack -max -digits 1 >> $rpt
report_tns -max -digits 1 >> $rpt

section "Clocks"
report_clock_properties >> $rpt

section "Critical path"
report_checks -path_delay max -format full -fields {fanout cap slew input_pins} \
  -digits 1 >> $rpt

section "Worst endpoints"
report_checks -path_delay max -group_path_count 30 -endpoint_path_count 1 -format end \
  -digits 1 >> $rpt

section "Worst register-to-register paths"
set regs [all_registers -edge_triggered]
report_checks -path_delay max -from $regs -to $regs -group_path_count 10 \
  -endpoint_path_count 1 -format end -digits 1 >> $rpt
report_checks -path_delay max -from $regs -to $regs -format full \
  -fields {fanout input_pins} -digits 1 >> $rpt

# Named paths of the whole top (none for a unit run): the worst path through each, found by
# the cells and nets it starts from, runs through or ends at. A pattern that matches nothing
# leaves its path without a slack, which syn/report.py reports as a failure.
proc named_path { title from through to {from_ref {DFF|fakeram|fakeregfile}} } {
  set fh [open $::rpt a]
  puts $fh "-- path: $title"
  close $fh
  set args {}
  foreach {option kind pattern} [list -from cells $from -through nets $through -to cells $to] {
    if {$pattern eq ""} {
      continue
    }
    set objects [get_$kind -quiet $pattern]
    if {$option eq "-from"} {
      set objects [filter_cells $objects $from_ref]
    } elseif {$kind eq "cells"} {
      set objects [filter_cells $objects {DFF|fakeram|fakeregfile}]
    }
    if {[llength $objects] == 0} {
      set fh [open $::rpt a]
      puts $fh "no $kind match $pattern"
      close $fh
      return
    }
    lappend args $option $objects
  }
  report_checks -path_delay max {*}$args -format full -fields {fanout cap slew} \
    -digits 1 >> $::rpt
}

# The cells whose library cell matches a pattern: registers and RAM macros, where a path
# starts or ends.
proc filter_cells { cells ref_pattern } {
  set found {}
  foreach cell $cells {
    if {[regexp $ref_pattern [get_property $cell ref_name]]} {
      lappend found $cell
    }
  }
  return $found
}

section "Named paths"
if {$::env(DESIGN_NAME) eq "idscp_top"} {
  # The compute core's branch resolution to issue: from the EX stage registers (operands,
  # branch compare, mispredict and the per-hart flush of RR and issue) to the registers the
  # issue select loads (the RR stage and the issue arbiters). The flattened netlist keeps no
  # net of the flush itself, so the path is found by its ends.
  named_path "compute branch resolve to issue" {u_cmp.u_pipeline.ex_q*} {} \
    {u_cmp.u_pipeline.rr_q* u_cmp.u_pipeline.rr_valid_q* u_cmp.u_pipeline.u_issue.*}
  # The load-store unit's response into the compute pipeline: from any register or RAM of the
  # load-store unit to a register of the pipeline.
  named_path "LSU response into the compute pipeline" {u_lsu.*} {} {u_cmp.u_pipeline.*}
  # The data-cache lookup: from the data RAM macros of the cache (the RAM read), through the
  # SECDED decoders, forwarding, way select and alignment, to wherever it ends.
  named_path "data-cache lookup" {u_lsu.u_mem.u_dcache.*u_data_ram*} {} {} \
    {fakeram|fakeregfile}
}

section "Unclocked and unconstrained checks"
check_setup -verbose -unconstrained_endpoints -no_clock >> $rpt

section "End of report"
