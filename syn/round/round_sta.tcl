# The ASAP7 SIMPLE library has timing groups on output pins, a known harmless warning
suppress_msg 1212

foreach lib $::env(SME_LIBS) {
  read_liberty $lib
}
read_verilog $::env(SME_BUILD)/sme_aes_round.v
link_design sme_aes_round

# Inputs behave like the previous stage's flops, outputs feed the next stage's flops
create_clock -name clk -period 1667 [get_ports clk]
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_driving_cell -lib_cell DFFHQNx2_ASAP7_75t_R -pin QN -from_pin CLK $data_inputs
set_input_delay 0 -clock clk $data_inputs
set_output_delay 0 -clock clk [all_outputs]
set_load 4 [all_outputs]

report_checks -path_delay max -group_path_count 1 -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
