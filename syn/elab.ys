# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net
hierarchy -check -top dmi_ifu
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
