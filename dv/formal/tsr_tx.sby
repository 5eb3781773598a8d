[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_csr_if.sv eu_tx_if.sv eu_rx_time_if.sv eu_fp_res_if.sv eu_tsr.sv eu_tsr_formal.sv --top eu_tsr_formal
prep -top eu_tsr_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_csr_if.sv
rtl/eu_tx_if.sv
rtl/eu_rx_time_if.sv
rtl/eu_fp_res_if.sv
rtl/eu_tsr.sv
dv/formal/eu_tsr_formal.sv
