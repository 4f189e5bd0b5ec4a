# Hold repair may add buffers up to 60 % of the instance count, where the
# tool stops at 20 %. A register file's write data pins hold for 50 ps, and
# sme_xts has 1,104 of them behind input ports, which takes about 3,500
# buffers, more than its 3,748 cells give at 20 %.
if {![llength [info procs flow_repair_timing_helper]]} {
  rename repair_timing_helper flow_repair_timing_helper
  proc repair_timing_helper {args} {
    flow_repair_timing_helper {*}$args -max_buffer_percent 60
  }
}
