# Idaho-SCP: hook after the layout flow's final report (POST_FINAL_REPORT_TCL in syn/config.mk).
#
# The flow's own final metrics give the worst setup and hold slack over all corners together;
# the release check needs them per corner. For each corner of CORNERS (WC, BC) this records
# the worst slack and the total negative slack of setup and of hold as metrics
# finish__timing__<setup|hold>__<ws|tns>__corner:<corner>, which syn/report.py reads. The
# parasitics are the final report's (estimated from global routing on this platform).
foreach corner $::env(CORNERS) {
  foreach {kind min_max} {setup -max hold -min} {
    set ws  [sta::worst_slack -corner $corner $min_max]
    set tns [sta::total_negative_slack -corner $corner $min_max]
    utl::metric_float "timing__${kind}__ws__corner:$corner" $ws
    utl::metric_float "timing__${kind}__tns__corner:$corner" $tns
    puts [format "pnr_corners.tcl: %s %s worst slack %.1f, TNS %.1f" $corner $kind $ws $tns]
  }
}

# Unrouted nets of the routed design, counted here rather than assumed from the flow's own stop
# on an unrouted net: every signal net (not power, ground or a special net) with two or more
# pins that has no routed wire and is not connected by abutment. Recorded as the metric
# finish__route__net__unrouted, which syn/report.py requires to be 0.
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2 || [$net getWire] ne "NULL" || [$net isConnectedByAbutment]} {
    continue
  }
  if {$unrouted < 20} {
    puts "pnr_corners.tcl: unrouted net [$net getName] ($pins pins)"
  }
  incr unrouted
}
utl::metric_int "route__net__unrouted" $unrouted
puts "pnr_corners.tcl: $unrouted unrouted nets"
