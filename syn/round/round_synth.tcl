yosys -import

set root $::env(SME_ROOT)
set build $::env(SME_BUILD)
set libs $::env(SME_LIBS)
set seq_lib [lsearch -inline $libs *SEQ*]

read_slang --keep-hierarchy -G ROUND=$::env(SME_ROUND) -G BLOCKS=$::env(SME_BLOCKS) -G SIDE_W=8 \
  --top sme_aes_round \
  $root/rtl/pkg/sme_pkg.sv \
  $root/rtl/common/sme_aes_sbox.sv \
  $root/rtl/aes/sme_aes_select_copy.sv \
  $root/rtl/aes/sme_aes_round.sv

# The select copies keep their own modules through synth, so they are not merged
hierarchy -top sme_aes_round
synth -top sme_aes_round -flatten
opt_clean -purge
select -assert-count [expr {16 * $::env(SME_BLOCKS) + 1}] sme_aes_round/t:sme_aes_select_copy*

# Map flops and logic to the slow-corner cells
set lib_args {}
foreach lib $libs {
  lappend lib_args -liberty $lib
}
set dont_use {}
foreach pattern {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {
  lappend dont_use -dont_use $pattern
}
dfflibmap -liberty $seq_lib {*}$dont_use

set constr [open $build/abc.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr
abc -D 1667 -script $root/syn/round/round.abc -constr $build/abc.constr {*}$lib_args {*}$dont_use

# Flatten without a further opt_merge, so the copies stay apart
setattr -mod -unset keep_hierarchy sme_aes_select_copy*
flatten -noscopeinfo
hierarchy -top sme_aes_round
setundef -zero
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge
tee -o $build/cells.txt stat {*}$lib_args
write_verilog -noattr -noexpr $build/sme_aes_round.v
