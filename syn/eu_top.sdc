current_design eu_top

set clk_period 4006
create_clock -name core_clock -period $clk_period [get_ports clk]

# Front-end and APB ports are registered on both sides of the interface, so
# a fifth of the period is left to the outside world in each direction.
set io_max [expr {$clk_period * 0.2}]
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports pll_lock]]

set_input_delay -max $io_max -clock core_clock $data_inputs
set_input_delay -min $io_min -clock core_clock $data_inputs
set_output_delay -max $io_max -clock core_clock [all_outputs]
# Clocks are ideal wherever this file is read, and the flops outside the pins
# are taken to sit behind a tree as deep as the block's own, so an output
# must hold for the hold margin after the edge. The minimum output delay is
# negative to make that a hold requirement.
set_output_delay -min [expr {-$io_min}] -clock core_clock [all_outputs]

# pll_lock is asynchronous and enters through the two-flop synchronizer.
set_false_path -from [get_ports pll_lock]
