# The ASAP7 SIMPLE library has timing groups on output pins, a known harmless warning
suppress_msg 1212

set build $::env(SME_BUILD)
set top $::env(SME_TOP)
set whole [expr {$top eq "sme_top"}]
set period 1667
set path_count 20

foreach lib [concat $::env(SME_LIBS) $::env(SME_MACRO_LIBS)] {
  read_liberty $lib
}
if {$whole} {
  foreach netlist $::env(SME_NETLISTS) {
    read_verilog $netlist
  }
}
read_verilog $build/$top.v
link_design $top

# A unit without a clock port is timed against a virtual clock of the same period,
# so its outputs are all reached from its inputs and listed below
set clock_ports [get_ports -quiet clk]
set reset_ports [get_ports -quiet rst_n]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $period $clock_ports
  set data_inputs [delete_from_list [all_inputs] $clock_ports]
} else {
  create_clock -name clk -period $period
  set data_inputs [all_inputs]
}
set_driving_cell -lib_cell DFFHQNx2_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
set_load 4 [all_outputs]

# Port budget
# Both AXI partners, the key port and the APB host are assumed to launch from
# and capture into their own flops near our pins. We give them a fifth of the
# cycle (333 ps) on each side, which covers their clock-to-output or setup
# plus a short wire, and leaves 80% of the cycle to any logic between our
# pins and our flops. A unit timed alone sits between the flops of its
# neighbours, so its ports get no budget beyond a flop's drive and load.
if {$whole} {
  set io_delay [expr {round($period * 0.2)}]
} else {
  set io_delay 0
}
set_input_delay $io_delay -clock clk $data_inputs
set_output_delay $io_delay -clock clk [all_outputs]

proc path_line {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  return [format "%10.1f  %s -> %s" $slack $start $end]
}

# Combinational paths from input to output ports, one per port pair. The
# reset exception below is not yet set, so reset paths are found too.
proc port_paths {from tag} {
  set paths [find_timing_paths -from $from -to [all_outputs] \
    -group_path_count 100000 -endpoint_path_count 1000 -unique_paths_to_endpoint]
  foreach path $paths {
    puts "$tag [path_line $path]"
  }
  return [llength $paths]
}

if {$whole} {
  puts "== input to output paths"
  set comb_count [port_paths [delete_from_list $data_inputs $reset_ports] comb]
  puts "input to output path count $comb_count"

  # The AXI and key ports must hold their valids and readies low for the
  # whole reset, and with a synchronous reset only a gate on rst_n does that
  # from the first reset cycle. These paths are listed apart and allowed.
  puts "== reset to output paths"
  set reset_count [port_paths $reset_ports reset]
  puts "reset to output path count $reset_count"
}

# Output ports of a unit
# Every output of a unit must leave from one flop, through buffers or
# inverters at most, or from a flop gated by rst_n. We follow the worst few
# paths into each output bit and list every bit that another port, several
# flops or logic reach, and every bit that no timed path reaches (a constant).
proc single_input {pin} {
  set cell [get_cells -quiet -of_objects $pin]
  if {$cell eq ""} {
    return 0
  }
  return [regexp {^(BUF|INV|HB)} [get_property $cell ref_name]]
}

proc output_class {port} {
  set paths [find_timing_paths -to $port -path_delay max -group_path_count 4 \
    -endpoint_path_count 4 -unique_paths_to_endpoint]
  if {[llength $paths] == 0} {
    return [list constant - -]
  }
  set reset 0
  set starts {}
  set data_path {}
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    if {$start eq "rst_n"} {
      set reset 1
      continue
    }
    if {[lsearch -exact $starts $start] < 0} {
      lappend starts $start
    }
    if {$data_path eq ""} {
      set data_path $path
    }
  }
  if {$data_path eq ""} {
    return [list reset_only - rst_n]
  }
  set slack [format "%.1f" [get_property $data_path slack]]
  set points [get_property $data_path points]
  set first [get_property [lindex $points 0] pin]
  if {[get_cells -quiet -of_objects $first] eq ""} {
    return [list input $slack [lindex $starts 0]]
  }
  if {[llength $starts] > 1} {
    return [list logic $slack [join $starts ,]]
  }

  # The launch is the flop's clock and output pins, then one pin in and one
  # out per cell up to the port
  set gated 0
  foreach point [lrange $points 2 end-1] {
    set pin [get_property $point pin]
    if {[get_property $pin direction] eq "input" && ![single_input $pin]} {
      set gated 1
    }
  }
  if {$gated && !$reset} {
    return [list logic $slack [lindex $starts 0]]
  }
  return [list flop $slack [lindex $starts 0]]
}

if {!$whole} {
  puts "== outputs"
  set listed 0
  set outputs [all_outputs]
  foreach port $outputs {
    lassign [output_class $port] class slack start
    if {$class ne "flop"} {
      puts "output $class $slack [get_full_name $port] $start"
      incr listed
    }
  }
  puts "outputs not from a flop $listed of [llength $outputs]"
}

# Resets
# rst_n reaches every flop of every unit on one unbuffered net, so before
# placement its delay is that of a single net with thousands of loads and says
# nothing. The reset tree is built and timed in layout; here only data pins
# are timed.
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}

puts "== worst path"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1

puts "== worst paths"
puts [format "%10s  %s" "slack ps" "startpoint -> endpoint"]
foreach path [find_timing_paths -path_delay max -group_path_count $path_count -endpoint_path_count 1] {
  puts [path_line $path]
}

if {$whole} {

  # A path between units enters a unit through one of its input pins, from
  # another unit or from a port. We list the worst ones into each unit.
  puts "== paths between units"
  set between 0
  foreach unit [get_cells *] {
    set inputs [get_pins -quiet [get_full_name $unit]/* -filter "direction == input"]
    set inputs [delete_from_list $inputs [get_pins -quiet [get_full_name $unit]/clk]]
    if {[llength $inputs] == 0} {
      continue
    }
    foreach path [find_timing_paths -path_delay max -through $inputs \
      -group_path_count $path_count -endpoint_path_count 1] {
      puts "between [path_line $path]"
      incr between
    }
  }
  puts "paths between units listed $between"

  puts "== unit slack"
  set data_pins [all_registers -data_pins]
  foreach unit [get_cells *] {
    set name [get_full_name $unit]
    set pins {}
    foreach pin $data_pins {
      if {[string match "$name/*" [get_full_name $pin]]} {
        lappend pins $pin
      }
    }
    set paths {}
    if {[llength $pins] > 0} {
      set paths [find_timing_paths -path_delay max -to $pins -group_path_count 1]
    }
    if {[llength $paths] > 0} {
      puts "unit [get_property $unit ref_name] $name [path_line [lindex $paths 0]]"
    }
  }
}

puts "== summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== end"
