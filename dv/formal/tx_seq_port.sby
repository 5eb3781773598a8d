[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_csr_if.sv eu_tx_if.sv eu_sts_if.sv eu_tx_seq.sv eu_tx_seq_formal.sv --top eu_tx_seq_formal
prep -top eu_tx_seq_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_csr_if.sv
rtl/eu_tx_if.sv
rtl/eu_sts_if.sv
rtl/eu_tx_seq.sv
dv/formal/eu_tx_seq_formal.sv
