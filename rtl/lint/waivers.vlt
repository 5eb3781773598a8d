`verilator_config
// The shared package serves every unit and every build, so each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/rtl/eu_pkg.sv"
