`verilator_config

// Testbench, checker and model code is left out of the line points, so only the
// RTL is measured. The cover properties of the checkers still count.
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
