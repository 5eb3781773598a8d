[options]
mode prove
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang eu_div_iter.sv eu_div_iter_formal.sv --top eu_div_iter_formal -G NUM_W=8 -G DEN_W=4 -G QUO_W=4 -G SLICE_W=2 -G PRODUCT_CHECK=1
prep -top eu_div_iter_formal

[files]
rtl/eu_div_iter.sv
dv/formal/eu_div_iter_formal.sv
