read_slang -F rtl/eu_top.f --top eu_top
hierarchy -check -top eu_top
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
stat
