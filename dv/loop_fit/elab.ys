read_slang rtl/eu_pkg.sv rtl/eu_div_iter.sv rtl/eu_loop_fit_acc.sv rtl/eu_loop_fit_solve.sv rtl/eu_loop_fit.sv --top eu_loop_fit
hierarchy -check -top eu_loop_fit
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
