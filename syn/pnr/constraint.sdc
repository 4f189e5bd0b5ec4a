# One clock at 600 MHz, every port timed against it
set clock_period 1667
set input_max [expr {0.20 * $clock_period}]
set input_min [expr {0.03 * $clock_period}]
set output_max [expr {0.20 * $clock_period}]
set output_min [expr {0.00 * $clock_period}]

# A block without a clock port is timed port to port against a
# virtual clock, with the same budgets on each side
if {[llength [get_ports -quiet clk]]} {
  create_clock -name clk -period $clock_period [get_ports clk]
} else {
  create_clock -name clk -period $clock_period
}
set_clock_uncertainty 20 [get_clocks clk]

# Port delays count from the clock as it reaches a register of the block. The
# neighbouring units sit on the same clock tree, so their data leaves one
# insertion delay after the root edge. Against the ideal root edge, every port
# path of a block with a deep tree failed hold by about its insertion delay.
set registers [all_registers -edge_triggered -clock_pins]
set reference {}
if {[llength $registers]} {
  set reference [list -reference_pin [lindex $registers 0]]
}
set inputs [all_inputs -no_clocks]
set_input_delay -max $input_max -clock clk {*}$reference $inputs
set_input_delay -min $input_min -clock clk {*}$reference $inputs
set_output_delay -max $output_max -clock clk {*}$reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$reference [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $inputs
set_load 3.898 [all_outputs]

# Round stage override
#
# Every port of a round stage block (sme_aes_data_round_1 and the like) but
# clk and rst_n is driven straight by the previous stage's flops in the lane,
# so those inputs are timed from a flop instead of the 333.4 ps budget for
# ports behind logic. The delays are the
# clock-to-output delay of DFFHQNx1_ASAP7_75t_R at no load (59 ps slow, 27 ps
# fast) with 40 ps more on max for the wire between stages, and the flop drives
# the port so its load is counted too. rst_n comes from reset logic and keeps
# the common values.
if {[info exists ::env(DESIGN_NAME)] && [string match {sme_aes_*_round_*} $::env(DESIGN_NAME)]} {
  set stage_clock_to_output_max 59
  set stage_clock_to_output_min 27
  set stage_wire_max 40
  set stage_inputs [delete_from_list $inputs [get_ports rst_n]]
  set_input_delay -max [expr {$stage_clock_to_output_max + $stage_wire_max}] -clock clk \
    {*}$reference $stage_inputs
  set_input_delay -min $stage_clock_to_output_min -clock clk {*}$reference $stage_inputs
  set_driving_cell -lib_cell DFFHQNx1_ASAP7_75t_R -pin QN -from_pin CLK $stage_inputs
}
