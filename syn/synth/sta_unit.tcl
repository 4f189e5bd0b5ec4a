# The ASAP7 SIMPLE library has timing groups on output pins, a known harmless warning
suppress_msg 1212

set build $::env(SME_BUILD)
set top $::env(SME_TOP)
set period 1667
set path_count 20

foreach lib [concat $::env(SME_LIBS) $::env(SME_MACRO_LIBS)] {
  read_liberty $lib
}
read_verilog $build/$top.v
link_design $top

# A unit synthesized on its own sits between the flops of its neighbours, so
# its ports get no budget beyond a flop's clock-to-output and load
create_clock -name clk -period $period [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell DFFHQNx2_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_load 4 [all_outputs]

# Resets are timed in layout, see sta.tcl
set_false_path -from [get_ports rst_n]

proc path_line {path} {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set slack [get_property $path slack]
  return [format "%10.1f  %s -> %s" $slack $start $end]
}

puts "== worst path"
report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1

puts "== worst paths"
puts [format "%10s  %s" "slack ps" "startpoint -> endpoint"]
foreach path [find_timing_paths -path_delay max -group_path_count $path_count -endpoint_path_count 1] {
  puts [path_line $path]
}

puts "== summary"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== end"
