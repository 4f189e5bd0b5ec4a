yosys -import

set root $::env(SME_ROOT)
set build $::env(SME_BUILD)
set libs $::env(SME_LIBS)
set macro_libs $::env(SME_MACRO_LIBS)
set seq_lib [lsearch -inline $libs *SEQ*]

# Register file macros stay black boxes, and so do the buffers that the RAM
# wrapper places in front of their address and enable pins
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_liberty -lib [lsearch -inline $libs *INVBUF*]

# read_slang defines SYNTHESIS, which selects the macro branch of the RAM wrapper
cd $root
set top $::env(SME_TOP)
read_slang --keep-hierarchy -f $::env(SME_FILES) --top $top
hierarchy -top $top

# A unit run makes one unit instance of the top, interfaces flattened to ports,
# the new top
if {[info exists ::env(SME_UNIT)] && $::env(SME_UNIT) ne ""} {
  set unit $::env(SME_UNIT)
  tee -q -o $build/modules_$unit.txt ls
  set listing [open $build/modules_$unit.txt]
  set unit_module ""
  foreach line [split [read $listing] "\n"] {
    set name [string trim $line]
    if {[string match "$unit\$$top.*" $name]} {
      set unit_module $name
    }
  }
  close $listing
  if {$unit_module eq ""} {
    error "no instance of $unit in $top"
  }
  hierarchy -top $unit_module
  yosys rename -top $unit
  set top $unit
}

# Keep the units and the AES round stages as modules, flatten the rest into
# them. ABC then runs per module, which bounds its memory.
foreach unit $::env(SME_UNITS) {
  setattr -mod -set keep_hierarchy 1 "$unit\$*"
}
setattr -mod -set keep_hierarchy 1 {sme_aes_round$*}

# Arrays still inferred after the coarse steps become flops, so list them
synth -top $top -flatten -run :map_ram
tee -q -o $build/memories_$top.txt dump t:\$mem_v2
synth -top $top -flatten -run map_ram:
opt_clean -purge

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
# The AES round stages get the deeper script of the round-stage run, the
# rest a single mapping pass to keep the run time down
set rounds {sme_aes_round$*}
abc -D 1667 -script $root/syn/round/round.abc -constr $build/abc.constr {*}$lib_args {*}$dont_use $rounds
abc -D 1667 -script $root/syn/synth/synth.abc -constr $build/abc.constr {*}$lib_args {*}$dont_use * $rounds %d

setundef -zero
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Name cells after their nets, so that paths read as registers
autoname

# Cells and area, whole design and per unit
foreach lib $macro_libs {
  lappend lib_args -liberty $lib
}
tee -o $build/stat_$top.txt stat {*}$lib_args -top $top
tee -q -o $build/stat_$top.json stat -json {*}$lib_args -top $top
write_verilog -noattr -noexpr $build/$top.v
