# Elaboration checks of one build, after read_slang: no latch, no combinational loop, no undriven or
# multiply driven net
hierarchy -check -top gl_lsu
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
