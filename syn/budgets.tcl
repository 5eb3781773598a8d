# SHARES OF THE CYCLE
# In percent of the cycle. A path between two units spends the driver's output
# share, the route allowance and the receiver's input share.
set out_share 30
set route_share 10
set in_share 60

# rst_n comes straight from the block pin, where a fifth of the cycle is
# spent, and then crosses the die on the buffered reset tree, which gets
# another 600 ps, so it leaves a unit 65% of the cycle.
set reset_share 65

# HOLD AT A BOUNDARY
# In picoseconds. Every flop of the assembled block sits behind a clock tree
# of about the same latency, so the earliest change at a boundary is the hold
# margin after the driver's tree. The allowance is the insertion delay to the
# flops of eu_tx_seq at WC (76 to 83 ps after CTS, 41 to 45 ps at BC).
set hold_margin 20
set tree_allowance 80

# PORT BUDGETS
# A port that matches a row of budgets.tsv has the share of that row, an
# output share for an output and an input share for an input. Ports are
# matched without their bit index, and the first matching row wins.
set port_budgets {}
set budget_file [file join [file dirname [info script]] budgets.tsv]
set budget_table [open $budget_file r]
gets $budget_table
while {[gets $budget_table line] >= 0} {
  set fields [split $line "\t"]
  if {[llength $fields] != 5 || [lindex $fields 2] ni {input output}
      || ![string is integer -strict [lindex $fields 3]] || [string trim [lindex $fields 4]] eq ""} {
    close $budget_table
    error "unparsed line in $budget_file: $line"
  }
  lappend port_budgets [lrange $fields 0 3]
}
close $budget_table

proc port_budget {unit port direction} {
  foreach row $::port_budgets {
    lassign $row row_unit pattern row_direction share
    if {$row_unit eq $unit && $row_direction eq $direction && [string match $pattern $port]} {
      return $share
    }
  }
  if {$port eq "rst_n"} {
    return $::reset_share
  }
  if {$direction eq "input"} {
    return $::in_share
  }
  return $::out_share
}
