# Elaboration check of the whole design: no latch, loop, undriven or
# multiply driven net
read_slang -f rtl/bdn_fbc.f --top bdn_fbc
hierarchy -check -top bdn_fbc
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
