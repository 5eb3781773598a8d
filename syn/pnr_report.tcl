set report [file join $::env(REPORTS_DIR) 6_unit_check.rpt]
set out [open $report w]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  puts $out "setup $corner [format %.1f [sta::worst_slack -corner $corner -max]]"
  puts $out "hold $corner [format %.1f [sta::worst_slack -corner $corner -min]]"
}

# ROUTED NETS
set signal_nets 0
set unrouted_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted_nets
  }
}
puts $out "nets $signal_nets"
puts $out "unrouted $unrouted_nets"
close $out
