[options]
mode prove
depth 72

[engines]
smtbmc bitwuzla

[script]
read_slang eu_div_iter.sv eu_div_iter_formal.sv --top eu_div_iter_formal -G NUM_W=87 -G DEN_W=42 -G QUO_W=33 -G SLICE_W=32 -G PRODUCT_CHECK=0
prep -top eu_div_iter_formal

[files]
rtl/eu_div_iter.sv
dv/formal/eu_div_iter_formal.sv
