set clk_period 4000
create_clock -name core_clock -period $clk_period [get_ports clk]

# INPUTS
# A boundary-crossing path has logic on both sides, so inputs and outputs
# each take 40% of the cycle (the neighbour's flop, its output logic and the
# route across the top). A path straight through a unit keeps the other
# fifth. The earliest change is a bare flop output, one clock-to-Q (about
# 35 ps at the fast corner) after the edge.
set in_max [expr {$clk_period * 0.4}]
set in_min 35

# rst_n comes straight from the block pin, where a fifth of the cycle is
# spent, and then crosses the die on the buffered reset tree, which gets
# another 600 ps. It arrives no earlier than the 20 ps minimum of the pin.
set reset_max [expr {$clk_period * 0.35}]
set reset_min 20

# Units see pll_lock only after the synchronizer in eu_top, so every input
# other than clk and rst_n is synchronous data.
set reset_ports [get_ports rst_n]
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] $reset_ports]

set_input_delay -max $in_max -clock core_clock $data_inputs
set_input_delay -min $in_min -clock core_clock $data_inputs
set_input_delay -max $reset_max -clock core_clock $reset_ports
set_input_delay -min $reset_min -clock core_clock $reset_ports

# OUTPUTS
# The receiving unit takes its 40% for its input logic, its setup and the route.
set out_max [expr {$clk_period * 0.4}]

# A port can feed a flop of the neighbour directly. That flop sees the clock
# through a tree like ours and needs a few ps of hold at the fast corner, so
# the port must hold for 20 ps after the edge.
set out_min -20

set_output_delay -max $out_max -clock core_clock [all_outputs]
set_output_delay -min $out_min -clock core_clock [all_outputs]
