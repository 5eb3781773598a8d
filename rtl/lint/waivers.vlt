`verilator_config
// The shared package serves every unit and every build, so each build uses only part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/eu_pkg.sv"
// The interface member abort is renamed in Verilator's C++ model, and no harness reads it there.
lint_off -rule SYMRSVDWORD -file "*rtl/eu_csr_if.sv" -match "*abort*"
lint_off -rule SYMRSVDWORD -file "*rtl/eu_tx_if.sv" -match "*abort*"
