[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
read_slang eu_pkg.sv eu_csr_if.sv eu_fp_res_if.sv eu_range_if.sv eu_round_record.sv eu_round_record_formal.sv --top eu_round_record_formal
prep -top eu_round_record_formal
memory_map -rom-only

[files]
rtl/eu_pkg.sv
rtl/eu_csr_if.sv
rtl/eu_fp_res_if.sv
rtl/eu_range_if.sv
rtl/eu_round_record.sv
dv/formal/eu_round_record_formal.sv
