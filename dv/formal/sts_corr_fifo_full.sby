[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_ram_1r1w.sv eu_sts_corr_fifo.sv eu_sts_corr_fifo_formal.sv --top eu_sts_corr_fifo_formal -G BANK_DEPTH=128
prep -top eu_sts_corr_fifo_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_ram_1r1w.sv
rtl/eu_sts_corr_fifo.sv
dv/formal/eu_sts_corr_fifo_formal.sv
