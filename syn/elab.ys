# Elaboration check of the whole design
read_slang -f rtl/bvx_top.f --top bvx_top
hierarchy -check -top bvx_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat -top bvx_top
