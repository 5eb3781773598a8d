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

# CLOCK TREE PER CORNER
# The rising-edge latency to the earliest and latest flop, which the hold
# allowance of the unit budgets is compared with.
foreach corner $::env(CORNERS) {
  sta::redirect_string_begin
  report_clock_latency -scenes $corner -digits 1
  set text [sta::redirect_string_end]
  if {![regexp -line {^\s*([-0-9.]+)\s+([-0-9.]+) latency$} $text -> earliest latest]} {
    close $out
    error "no clock latency at $corner"
  }
  puts $out "tree $corner $earliest $latest"
}
close $out

# WORST PATHS
set paths [file join $::env(REPORTS_DIR) 6_unit_paths.rpt]
file delete -force $paths
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -corner $corner -path_delay $delay -group_path_count 3 \
      -fields {fanout cap slew input_pins} -digits 1 >> $paths
  }
}
