# Elaboration check: no latch, no combinational loop, no undriven or multiply driven net
read_slang -D SYNTHESIS -f rtl/gl_lsu.f --top gl_lsu
hierarchy -check -top gl_lsu
proc
opt_clean
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
