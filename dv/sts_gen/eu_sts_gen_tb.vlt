`verilator_config
// The testbench opens out whole interfaces around one unit, so the signals that only other units read stay unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/eu_*_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/eu_*_if.sv"
