# Whole-design read: no latch, no combinational loop, no undriven or multiply driven net
# Without SYNTHESIS the RAM wrapper keeps its arrays, since the macro
# branch needs the platform libraries (make synth reads them)
read_slang --no-synthesis-define -f rtl/sme.f --top sme_top
hierarchy -check -top sme_top
proc
flatten
opt_clean

# Latches, then loops and drivers
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert
