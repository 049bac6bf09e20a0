# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang -f rtl/kd_adapter.f --top kd_adapter
hierarchy -check -top kd_adapter
proc
flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
