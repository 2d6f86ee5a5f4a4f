# Elaboration check of the whole design, read by the Makefile for the chosen configuration
hierarchy -check -top bvx_top
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
stat -top bvx_top
