// Performance counts for the testbench: tracker entries by what they wait on, and the
// passes of both metadata banks, handed over every clock
module sme_perf_mon
  import sme_trk_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128
) (
    input logic clk,
    input logic rst_n,

    input sme_trk_st_e [NUM_TRK-1:0] e_state,
    input logic        [NUM_TRK-1:0] ctr_need,
    input logic        [NUM_TRK-1:0] ctr_out,
    input logic        [NUM_TRK-1:0] slot_out,
    input logic        [NUM_TRK-1:0] rsp_ready,
    input logic        [NUM_TRK-1:0] req_rsp,

    input logic bankc_pass,
    input logic bankm_pass
);

  import "DPI-C" function void sme_perf_sample(
    input int dram,
    input int counter,
    input int slot,
    input int order,
    input int bankc,
    input int bankm
  );

  int on_dram;
  int on_counter;
  int on_slot;
  int on_order;

  // Waiting on order: ready to answer, but an older read of the same ID has not
  always_comb begin
    on_dram = 0;
    on_counter = 0;
    on_slot = 0;
    on_order = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      on_dram += int'(e_state[i] == SME_TST_DRAM);
      on_counter += int'(ctr_need[i] || ctr_out[i]);
      on_slot += int'(slot_out[i]);
      on_order += int'(rsp_ready[i] && !req_rsp[i]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      sme_perf_sample(on_dram, on_counter, on_slot, on_order, int'(bankc_pass), int'(bankm_pass));
    end
  end

endmodule

bind sme_top sme_perf_mon #(
    .NUM_TRK(NUM_TRK)
) u_perf_mon (
    .clk       (clk),
    .rst_n     (rst_n),
    .e_state   (u_trk.e_state),
    .ctr_need  (u_trk.u_gcm.need_q),
    .ctr_out   (u_trk.u_gcm.pend_ctr_q),
    .slot_out  (u_trk.u_gcm.pend_mac_q),
    .rsp_ready (u_trk.rsp_ready),
    .req_rsp   (u_trk.req_rsp),
    .bankc_pass(u_mcache.u_bankc.t_valid),
    .bankm_pass(u_mcache.u_bankm.t_valid)
);
