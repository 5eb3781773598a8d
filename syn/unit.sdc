set clk_period 4000
create_clock -name core_clock -period $clk_period [get_ports clk]

# Every boundary port gets the share of the cycle that syn/budgets.tcl gives
# it, and the neighbour's share and the route allowance make up the external
# delay.
source [file join $::env(EU_ROOT) syn budgets.tcl]
set unit [current_design]

proc external_delay {share} {
  expr {$::clk_period * (100 - $share) / 100.0}
}

proc port_base {port} {
  regsub {\[[0-9]+\]$} [get_full_name $port] {} base
  return $base
}

# The earliest change at a boundary is the hold margin after the clock tree
# on both sides. A unit output must hold that long, and a unit input is
# assumed to hold that long, so the two hold budgets meet. The tree allowance
# goes into the delays rather than into a clock latency, because a source
# latency on core_clock reaches the unit's flops too and cancels.
set hold_delay [expr {$tree_allowance + $hold_margin}]

# INPUTS
foreach port [all_inputs -no_clocks] {
  set share [port_budget $unit [port_base $port] input]
  set_input_delay -max [external_delay $share] -clock core_clock $port
  set_input_delay -min $hold_delay -clock core_clock $port
}

# OUTPUTS
foreach port [all_outputs] {
  set share [port_budget $unit [port_base $port] output]
  set_output_delay -max [external_delay $share] -clock core_clock $port
  set_output_delay -min [expr {-$hold_delay}] -clock core_clock $port
}

# Every row of the unit must match a port, so that a renamed port can't lose
# its budget.
foreach row $port_budgets {
  lassign $row row_unit pattern direction
  if {$row_unit ne $unit} {
    continue
  }
  set ports [expr {$direction eq "input" ? [all_inputs] : [all_outputs]}]
  if {[llength [lsearch -glob -all [lmap port $ports {port_base $port}] $pattern]] == 0} {
    error "syn/budgets.tsv lists $direction $pattern, which $unit does not have"
  }
}
