// Idle DRAM client for a master-port share that has no unit behind it yet
module sme_dram_idle (
    sme_dram_if.client dram
);
  import sme_pkg::*;

  assign dram.ar_valid = 1'b0;
  assign dram.ar_idx   = '0;
  assign dram.ar_line  = '0;
  assign dram.w_valid  = 1'b0;
  assign dram.w_idx    = '0;
  assign dram.w_line   = '0;
  assign dram.w_data   = '0;
  assign dram.w_strb   = '0;
  assign dram.w_poison = 1'b0;

endmodule
