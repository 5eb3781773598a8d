[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_result_fifo.sv eu_result_fifo_formal.sv --top eu_result_fifo_formal -G RECORDS=16
prep -top eu_result_fifo_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_result_fifo.sv
dv/formal/eu_result_fifo_formal.sv
