# Whole-design read: no latch, no combinational loop, no undriven or multiply driven net
read_slang -f rtl/sme.f --top sme_top
hierarchy -check -top sme_top
proc
flatten
opt_clean

# Latches, then loops and drivers
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
