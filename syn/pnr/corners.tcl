# Final design timed at each corner, with its routing and antenna counts
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

set out [open $::env(REPORTS_DIR)/sme_corners.rpt w]
foreach corner $::env(CORNERS) {
  puts $out "corner $corner setup_ws [worst_slack -corner $corner -max]"
  puts $out "corner $corner hold_ws [worst_slack -corner $corner -min]"
  puts $out "corner $corner setup_tns [total_negative_slack -corner $corner -max]"
  puts $out "corner $corner hold_tns [total_negative_slack -corner $corner -min]"
}

# A signal net with more than one pin and no wire is unrouted
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts $out "nets signal $signal_nets"
puts $out "nets unrouted $unrouted"
puts $out "antenna violations [check_antennas]"
puts $out "end"
close $out
