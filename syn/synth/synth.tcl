yosys -import

set root $::env(SME_ROOT)
set build $::env(SME_BUILD)
set libs $::env(SME_LIBS)
set macro_libs $::env(SME_MACRO_LIBS)
set seq_lib [lsearch -inline $libs *SEQ*]
set units $::env(SME_UNITS)
set top $::env(SME_TOP)
set files rtl/sme.f
if {[info exists ::env(SME_FILES)] && $::env(SME_FILES) ne ""} {
  set files $::env(SME_FILES)
}

# Register file macros stay black boxes, and so do the buffers that the RAM
# wrapper places in front of their address and enable pins
foreach lib $macro_libs {
  read_liberty -lib $lib
}
read_liberty -lib [lsearch -inline $libs *INVBUF*]

# read_slang defines SYNTHESIS, which selects the macro branch of the RAM wrapper
cd $root
read_slang --keep-hierarchy -f $files --top sme_top
hierarchy -top sme_top

proc module_list {file} {
  tee -q -o $file ls
  set listing [open $file]
  set names {}
  foreach line [split [read $listing] "\n"] {
    set name [string trim $line]
    if {[string match {*$*} $name]} {
      lappend names $name
    }
  }
  close $listing
  return $names
}

# read_slang derives one module per instance, named after its path
proc instance_module {modules parent path} {
  set full "[lindex [split $parent \$] 1].$path"
  set found {}
  foreach name $modules {
    if {[lindex [split $name \$] 1] eq $full} {
      lappend found $name
    }
  }
  if {[llength $found] != 1} {
    error "expected one instance at $full, found [llength $found]"
  }
  return [lindex $found 0]
}

proc glob_quote {name} {
  return [string map {[ \\[ ] \\] * \\* ? \\? $ \\$} $name]
}

proc unit_module {modules unit} {
  set found [lsearch -all -inline -glob $modules "$unit\$sme_top.*"]
  if {[llength $found] != 1} {
    error "expected one instance of $unit in sme_top, found [llength $found]"
  }
  return [lindex $found 0]
}

# Signature of a module's RTLIL, blind to its name and to the numbers that
# Yosys gives new objects. Two copies with the same signature are the same
# circuit. A copy whose objects were numbered in another order is missed,
# which costs run time only.
proc module_signature {build module} {
  select -module $module *
  write_rtlil -selected $build/share_$::top.il
  select -clear
  set file [open $build/share_$::top.il]
  set text [read $file]
  close $file
  regsub -all -line {^(autoidx|module) .*$} $text {} text
  set numbers [dict create]
  set order {}
  foreach number [regexp -all -inline {\$[0-9]+} $text] {
    if {![dict exists $numbers $number]} {
      dict set numbers $number [dict size $numbers]
    }
    lappend order [dict get $numbers $number]
  }
  regsub -all {\$[0-9]+} $text {$} text
  return "$text\n$order"
}

set modules [module_list $build/modules_$top.txt]
if {$top eq "sme_top"} {

  # The units become black boxes under their own names, as in their netlists
  foreach unit $units {
    set module [unit_module $modules $unit]
    yosys rename $module $unit
    chtype -map $module $unit
    blackbox $unit
  }
  hierarchy -top sme_top
} else {

  # Our unit becomes the top, interfaces flattened to ports. A layout block can
  # instead take one instance inside the unit (SME_PART, its path below the
  # unit), and can cut instances out of its top (SME_CUT), their pins becoming
  # ports of the block.
  set module [unit_module $modules $top]
  if {[info exists ::env(SME_PART)] && $::env(SME_PART) ne ""} {
    set module [instance_module $modules $module $::env(SME_PART)]
  }
  set round_top [string match {sme_aes_round$*} $module]
  hierarchy -top $module

  # A cut instance may sit deeper than the top, so the top is flattened down
  # to the cut instances first
  set cuts {}
  if {[info exists ::env(SME_CUT)]} {
    set cuts $::env(SME_CUT)
    foreach cut $cuts {
      setattr -mod -set keep_hierarchy 1 [glob_quote [instance_module $modules $module $cut]]
    }
    setattr -mod -set keep_hierarchy 1 {sme_aes_round$*}
    flatten -noscopeinfo
  }
  if {[info exists ::env(SME_BLOCK)] && $::env(SME_BLOCK) ne ""} {
    set top $::env(SME_BLOCK)
  }
  yosys rename -top $top
  if {[llength $cuts]} {
    foreach cut $cuts {
      set cell [glob_quote $cut]
      select -assert-count 1 "$top/c:$cell"
      expose -evert -sep __ "$top/c:$cell"

      # The clock stays inside the block
      delete -port "$top/w:${cell}__clk"

      # Plain port names for the flow, g_mul[0].u_mul__y becoming g_mul_0_u_mul__y
      tee -q -o $build/cut_$top.txt select -list "$top/w:${cell}__*"
      set listing [open $build/cut_$top.txt]
      set wires [split [string trim [read $listing]] "\n"]
      close $listing
      yosys cd $top
      foreach wire $wires {
        set name [lindex [split [string trim $wire] /] end]
        set plain [string map {[ _ ] {} . _} $name]
        if {$plain ne $name} {
          yosys rename $name $plain
        }
      }
      yosys cd
      file delete $build/cut_$top.txt
    }
    hierarchy -top $top
  }

  # The AES round stages stay modules. Flatten what is below them, then map
  # each distinct stage once and point every copy of it at that one.
  setattr -mod -set keep_hierarchy 1 {sme_aes_round$*}
  flatten -noscopeinfo

  # The copies of a stage's select stay modules, so that no merge folds them
  # into one flop. They are all alike, and pointing them at one module keeps
  # the stage comparison below blind to their path names.
  set selects [lsearch -all -inline -glob [module_list $build/modules_$top.txt] {sme_aes_select_copy$*}]
  foreach copy [lrange $selects 1 end] {
    chtype -map $copy [lindex $selects 0]
  }
  set groups [dict create]
  foreach module [lsearch -all -inline -glob [module_list $build/modules_$top.txt] {sme_aes_round$*}] {
    dict lappend groups [module_signature $build $module] $module
  }
  dict for {signature copies} $groups {
    foreach copy [lrange $copies 1 end] {
      chtype -map $copy [lindex $copies 0]
    }
  }
  hierarchy -top $top
  file delete $build/share_$top.il
  set shared [open $build/shared_$top.txt w]
  dict for {signature copies} $groups {
    puts $shared "[lindex $copies 0] [llength $copies]"
  }
  close $shared
}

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

set constr [open $build/abc_$top.constr w]
puts $constr "set_driving_cell BUFx2_ASAP7_75t_R"
puts $constr "set_load 3.898"
close $constr

# The AES round stages get the deeper script of the round-stage run, the
# rest a single mapping pass to keep the run time down
set rounds {sme_aes_round$*}
if {[info exists round_top] && $round_top} {
  set rounds $top
}
abc -D 1667 -script $root/syn/round/round.abc -constr $build/abc_$top.constr {*}$lib_args {*}$dont_use $rounds
abc -D 1667 -script $root/syn/synth/synth.abc -constr $build/abc_$top.constr {*}$lib_args {*}$dont_use * $rounds %d

setundef -zero
hilomap -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
opt_clean -purge

# Name the flops after their nets, so that paths read as registers. Naming
# every cell gives names of thousands of characters (2.3 GB of netlist for
# sme_aes), too much for the timing run of the whole design.
autoname t:DFF*

# Cells and area
foreach lib $macro_libs {
  lappend lib_args -liberty $lib
}
tee -q -o $build/stat_$top.txt stat {*}$lib_args -top $top
tee -q -o $build/stat_$top.json stat -json {*}$lib_args -top $top
write_verilog -noattr -noexpr $build/$top.v
