# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
read_slang --keep-hierarchy -f rtl/kd_adapter.f --top kd_adapter
hierarchy -check -top kd_adapter
proc

# Module by module first: an output port bit, such as a field of a packed port, that nothing drives
# is seen only here, because flattening leaves it unused when no other unit reads it
check -assert

flatten
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
