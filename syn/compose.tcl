if {![info exists ::env(EU_CORNER)] || $::env(EU_CORNER) ni {WC BC}} {
  error "EU_CORNER must be WC for setup or BC for hold"
}
source [file join [file dirname [info script]] sta_read.tcl]
link_design eu_top
read_sdc $::env(EU_ROOT)/syn/eu_top.sdc
source [file join [file dirname [info script]] budgets.tcl]

set period [get_property [get_clocks core_clock] period]
set out_dir $::env(COMPOSE_DIR)

# The block pins keep a fifth of the cycle outside, as in syn/eu_top.sdc, so
# a block input pin drives like an output with 20% of the cycle spent and a
# block output pin receives like an input with 20% left.
set pin_share 20

proc base_name {name} {
  regsub {\[[0-9]+\]$} $name {} base
  return $base
}

# UNIT INSTANCES
# Every hierarchical instance at the top is a unit. The flow appends the
# instance path to the module name after a dollar sign.
set units [dict create]
foreach cell [get_cells *] {
  if {[get_property $cell is_hierarchical]} {
    set module [lindex [split [get_property $cell ref_name] "\$"] 0]
    dict set units [get_full_name $cell] [string trimleft $module "\\"]
  }
}
if {[dict size $units] == 0} {
  error "no unit instances in eu_top"
}

# A unit that synthesis flattened leaves its parts at the top, named after
# the unit's instance, and its ports can't be found. The synchronizer of
# pll_lock belongs to the top and is not a unit.
set top_wrappers {u_pll_sync}
foreach cell [get_cells *] {
  if {[regexp {^(u_[A-Za-z0-9_]+)\.} [get_full_name $cell] -> flattened]
      && $flattened ni $top_wrappers} {
    error "unit $flattened was flattened by synthesis, so its ports can't be checked"
  }
}

proc owner {pin_name} {
  set first [lindex [split $pin_name /] 0]
  if {[dict exists $::units $first] && [string first / $pin_name] > 0} {
    return $first
  }
  return ""
}

proc net_pins {pin} {
  set pins {}
  foreach net [get_nets -of_objects $pin] {
    set iterator [sta::Net_connected_pin_iterator $net]
    while {[$iterator has_next]} {
      lappend pins [$iterator next]
    }
    $iterator finish
  }
  return $pins
}

# Pins keep their bit index, as on the RAM macros. The instance path is
# escaped, because the flow writes instance names with dots and brackets in
# them.
proc sdf_name {pin} {
  set name [get_full_name $pin]
  if {[sta::Pin_is_top_level_port $pin]} {
    return $name
  }
  regexp {^(.*)/([^/]+)$} $name -> path port
  regsub -all {([^A-Za-z0-9_/])} $path {\\\1} escaped
  return $escaped/$port
}

# Every row of the budget table must match a port of a unit in the block.
set unit_ports [dict create]
foreach {instance module} $units {
  foreach pin [get_pins $instance/*] {
    set port [base_name [string range [get_full_name $pin] [string length $instance/] end]]
    dict lappend unit_ports "$module [get_property $pin direction]" $port
  }
}
foreach row $port_budgets {
  lassign $row module pattern direction
  set key "$module $direction"
  if {![dict exists $unit_ports $key]
      || [llength [lsearch -glob -all [dict get $unit_ports $key] $pattern]] == 0} {
    error "syn/budgets.tsv lists $module $direction $pattern, which the block does not have"
  }
}

# CONNECTIONS
# A connection is one bit from the pin that drives it (a cell output inside a
# unit, or a block input pin) to the cell inputs inside the receiving unit.
# Unit outputs to block output pins are connections too.
set connections {}
set load_port [dict create]
set output_drivers {}
set skipped_constant 0

foreach {instance module} $units {
  foreach pin [get_pins $instance/*] {
    set port [string range [get_full_name $pin] [string length $instance/] end]
    set base [base_name $port]
    if {$base eq "clk"} {
      continue
    }
    set direction [get_property $pin direction]
    set driver ""
    set driver_port ""
    set loads {}
    set pin_loads {}
    foreach connected [net_pins $pin] {
      set name [get_full_name $connected]
      if {[sta::Pin_is_leaf $connected]} {
        if {[get_property $connected direction] eq "output"} {
          set driver $connected
        } elseif {[owner $name] eq $instance} {
          lappend loads $connected
        }
      } elseif {[sta::Pin_is_top_level_port $connected]} {
        if {$direction eq "input"} {
          set driver $connected
          set driver_port [list eu_top [base_name $name]]
        } else {
          lappend pin_loads $connected
        }
      } elseif {[regexp {^([^/]+)/([^/]+)$} $name -> other other_port]
                && $other ne $instance && [get_property $connected direction] eq "output"} {
        set driver_port [list [dict get $units $other] [base_name $other_port]]
      }
    }
    if {$driver eq ""} {
      error "no driver on $instance/$port"
    }

    if {$direction eq "output"} {
      lappend output_drivers [list $instance $module $base $driver]
      foreach load $pin_loads {
        lappend connections [list $module $base $driver eu_top [base_name [get_full_name $load]] \
          [list $load]]
      }
      continue
    }

    foreach load $loads {
      dict set load_port [get_full_name $load] $base
    }
    if {$base eq "rst_n" || [owner [get_full_name $driver]] eq $instance
        || [llength $loads] == 0} {
      continue
    }
    if {$driver_port eq ""} {
      if {[owner [get_full_name $driver]] ne ""} {
        error "no unit port drives $instance/$port"
      }
      set driver_port [list eu_top [get_full_name $driver]]
    }
    lappend connections [list {*}$driver_port $driver $module $base $loads]
  }
}

if {[llength $connections] == 0} {
  error "no connections between units in eu_top"
}

# Unconstrained pins report infinite times, which are left out.
proc finite {value} {
  expr {[string is double -strict $value] && abs($value) < 1e30}
}

# HOLD AT THE FAST CORNER
# The netlist has ideal clocks, while in the assembled block every flop sits
# behind a tree of about the clock-tree allowance, and so do the flops outside
# the block pins. Both sides of a connection are moved by the allowance, as in
# syn/unit.sdc: the driver must change no earlier than the hold margin after
# its tree, and the receiver must need no more.
if {$corner eq "BC"} {
  # The arrival_min properties crash this OpenSTA, so the earliest arrival
  # is read from the worst path of each edge instead.
  proc earliest_arrival {pin edge} {
    set earliest ""
    foreach vertex [$pin vertices] {
      set path [sta::vertex_worst_arrival_path_rf $vertex $edge min]
      if {$path eq "NULL"} {
        continue
      }
      set arrival [sta::format_time [$path arrival] 3]
      if {[finite $arrival] && ($earliest eq "" || $arrival < $earliest)} {
        set earliest $arrival
      }
    }
    return $earliest
  }

  # The worst path also brings the arrivals up to date for the path reads.
  report_checks -path_delay min -digits 1

  set hold_budget [expr {$tree_allowance + $hold_margin}]
  set pairs [dict create]
  set unconstrained 0
  foreach connection $connections {
    lassign $connection driver_module driver_port driver receiver_module receiver_port loads
    set earliest ""
    foreach edge {rise fall} {
      set arrival [earliest_arrival $driver $edge]
      if {$arrival ne "" && ($earliest eq "" || $arrival < $earliest)} {
        set earliest $arrival
      }
    }
    if {$earliest eq ""} {
      incr skipped_constant
      continue
    }
    set need ""
    foreach load $loads {
      foreach edge {rise fall} {
        set arrival [earliest_arrival $load $edge]
        set slack [get_property $load slack_min_$edge]
        if {$arrival ne "" && [finite $slack] && ($need eq "" || $arrival - $slack > $need)} {
          set need [expr {$arrival - $slack}]
        }
      }
    }
    set key [list $driver_module $driver_port $receiver_module $receiver_port]
    if {![dict exists $pairs $key]} {
      dict set pairs $key [list 0 1e9 -1e9]
    }
    lassign [dict get $pairs $key] bits pair_earliest pair_need
    incr bits
    set pair_earliest [expr {min($pair_earliest, $tree_allowance + $earliest)}]
    if {$need ne ""} {
      set pair_need [expr {max($pair_need, $tree_allowance + $need)}]
    } else {
      incr unconstrained
    }
    dict set pairs $key [list $bits $pair_earliest $pair_need]
  }

  if {[dict size $pairs] == 0} {
    error "no earliest arrival on any connection"
  }

  set broken 0
  set report [open [file join $out_dir hold.txt] w]
  puts $report "driver\tport\treceiver\tport\tbits\tearliest change\thold need\tbudget\tverdict"
  dict for {key figures} $pairs {
    lassign $figures bits earliest need
    set faults {}
    if {$earliest < $hold_budget - 0.05} {
      lappend faults "output changes early"
    }
    if {$need > $hold_budget + 0.05} {
      lappend faults "input needs longer hold"
    }
    set verdict [expr {[llength $faults] ? [join $faults ", "] : "ok"}]
    if {[llength $faults]} {
      incr broken
    }
    set need_text [expr {$need < -1e8 ? "none" : [format %.0f $need]}]
    puts $report [join [list {*}$key $bits [format %.0f $earliest] $need_text \
      [format %.0f $hold_budget] $verdict] "\t"]
  }
  close $report

  puts "compose BC: [llength $connections] connected bits in [dict size $pairs] port pairs,\
    $skipped_constant constant bits, $unconstrained bits that reach no hold check"
  puts "compose BC: $broken hold faults"
  exit [expr {$broken > 0}]
}

# ROUTE ALLOWANCE
# Every connection gets the route allowance as a wire delay from its driver to
# each receiving cell, so a path through several units pays it at every
# boundary it crosses.
set route_delay [expr {$period * $route_share / 100.0}]
set sdf_path [file join $out_dir route.sdf]
set sdf [open $sdf_path w]
puts $sdf "(DELAYFILE\n (SDFVERSION \"3.0\")\n (DESIGN \"eu_top\")\n (DIVIDER /)"
puts $sdf " (TIMESCALE 1ps)\n (CELL\n  (CELLTYPE \"eu_top\")\n  (INSTANCE)\n  (DELAY\n   (INCREMENT"
foreach connection $connections {
  lassign $connection - - driver - - loads
  foreach load $loads {
    puts $sdf "    (INTERCONNECT [sdf_name $driver] [sdf_name $load]\
      ($route_delay))"
  }
}
puts $sdf "   )\n  )\n )\n)"
close $sdf

# A wire delay that does not land would leave its connection without the
# route allowance, so every warning of the reader stops the check.
sta::redirect_string_begin
set sdf_failed [catch {read_sdf $sdf_path} sdf_error]
set sdf_messages [sta::redirect_string_end]
if {$sdf_failed} {
  error "route delays not read: $sdf_error"
}
if {[regexp {(Warning|Error)[^\n]*} $sdf_messages message]} {
  error "route delays not annotated: $message"
}

proc worst_arrival {pin} {
  set worst ""
  foreach edge {rise fall} {
    set arrival [get_property $pin arrival_max_$edge]
    if {[finite $arrival] && ($worst eq "" || $arrival > $worst)} {
      set worst $arrival
    }
  }
  return $worst
}

proc earliest_required {pins} {
  set earliest ""
  foreach pin $pins {
    foreach edge {rise fall} {
      set arrival [get_property $pin arrival_max_$edge]
      set slack [get_property $pin slack_max_$edge]
      if {![finite $arrival] || ![finite $slack]} {
        continue
      }
      set required [expr {$arrival + $slack}]
      if {$earliest eq "" || $required < $earliest} {
        set earliest $required
      }
    }
  }
  return $earliest
}

proc share_of {module port direction} {
  if {$module eq "eu_top"} {
    return $::pin_share
  }
  return [port_budget $module $port $direction]
}

# COMBINATIONAL PORTS
# A unit output whose fan-in reaches past the unit's own flops is
# combinational from its inputs. Its budget must leave time after the input
# shares that feed it.
set through_ports [dict create]
foreach output $output_drivers {
  lassign $output instance module port driver
  set sources {}
  foreach start [get_fanin -to $driver -flat -startpoints_only] {
    set start_owner [owner [get_full_name $start]]
    if {$start_owner ne $instance} {
      lappend sources [expr {$start_owner eq "" ? "eu_top" : [dict get $units $start_owner]}]
    }
  }
  if {[llength $sources] == 0} {
    continue
  }
  set inputs {}
  foreach cone_pin [get_fanin -to $driver -flat] {
    set name [get_full_name $cone_pin]
    if {[dict exists $load_port $name] && [owner $name] eq $instance} {
      lappend inputs [dict get $load_port $name]
    }
  }
  dict lappend through_ports "$module $port" {*}[lsort -unique $inputs]
}

set broken 0
set through_out [open [file join $out_dir through.txt] w]
puts $through_out "unit\toutput\tshare\tinputs\tinput shares\tverdict"
dict for {key inputs} $through_ports {
  lassign $key module port
  set inputs [lsort -unique $inputs]
  set share [port_budget $module $port output]
  set verdict ok
  set input_shares {}
  foreach input $inputs {
    set input_share [port_budget $module $input input]
    lappend input_shares $input_share
    if {100 - $input_share >= $share} {
      set verdict "no time through the unit"
    }
  }
  if {$verdict ne "ok"} {
    incr broken
  }
  puts $through_out "$module\t$port\t$share\t[join $inputs { }]\t[join $input_shares { }]\t$verdict"
}
close $through_out

# MEASUREMENTS
# Bits of one port pair are reported together, with the worst of them.
set pairs [dict create]
set unconstrained 0
foreach connection $connections {
  lassign $connection driver_module driver_port driver receiver_module receiver_port loads
  set arrival [worst_arrival $driver]
  if {$arrival eq ""} {
    incr skipped_constant
    continue
  }
  set required [earliest_required $loads]
  set key [list $driver_module $driver_port $receiver_module $receiver_port]
  if {![dict exists $pairs $key]} {
    dict set pairs $key [list 0 -1e9 -1e9]
  }
  lassign [dict get $pairs $key] bits worst_arrival worst_input
  incr bits
  set worst_arrival [expr {max($worst_arrival, $arrival)}]
  if {$required ne ""} {
    set worst_input [expr {max($worst_input, $period - $required)}]
  } else {
    incr unconstrained
  }
  dict set pairs $key [list $bits $worst_arrival $worst_input]
}

set report [open [file join $out_dir compose.txt] w]
puts $report "driver\tport\treceiver\tport\tbits\tarrival\toutput budget\tinput delay\tinput budget\tshares\tverdict"
set pair_count 0
dict for {key figures} $pairs {
  lassign $key driver_module driver_port receiver_module receiver_port
  lassign $figures bits arrival input_delay
  set out_budget [share_of $driver_module $driver_port output]
  set in_budget [share_of $receiver_module $receiver_port input]
  set shares [expr {$out_budget + $route_share + $in_budget}]
  set faults {}
  if {$shares > 100} {
    lappend faults "shares over the cycle"
  }
  if {$arrival > $period * $out_budget / 100.0 + 0.05} {
    lappend faults "output late"
  }
  if {$input_delay > $period * $in_budget / 100.0 + 0.05} {
    lappend faults "input logic long"
  }
  set verdict [expr {[llength $faults] ? [join $faults ", "] : "ok"}]
  if {[llength $faults]} {
    incr broken
  }
  incr pair_count
  set input_text [expr {$input_delay < 0 ? "none" : [format %.0f $input_delay]}]
  puts $report [join [list $driver_module $driver_port $receiver_module $receiver_port $bits \
    [format %.0f $arrival] [format %.0f [expr {$period * $out_budget / 100.0}]] $input_text \
    [format %.0f [expr {$period * $in_budget / 100.0}]] $shares $verdict] "\t"]
}
close $report

puts "compose WC: [llength $connections] connected bits in $pair_count port pairs,\
  $skipped_constant constant bits, $unconstrained bits that reach no flop"
puts "compose WC: [dict size $through_ports] combinational unit outputs"
puts "compose WC: $broken setup faults"
if {$broken > 0} {
  exit 1
}
