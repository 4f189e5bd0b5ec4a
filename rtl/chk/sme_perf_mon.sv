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
    input logic bankm_pass,
    input logic [2:0] bankc_kind,

    // Bank C tracker lookups at D
    input logic c_look,
    input logic c_again,
    input logic c_stale,
    input logic c_pick_fresh,
    input logic c_way_hit,
    input logic c_mshr_hit,
    input logic c_wb_hit,
    input logic c_retry,
    input logic c_walk_free,

    // Bank C list answers
    input logic c_ans,
    input logic c_ans_again,
    input logic c_ans_retry,
    input logic c_ans_copy,

    // Bank M slot requests at D and list pops
    input logic m_retry,
    input logic m_write,
    input logic m_way_hit,
    input logic m_pop_retry,
    input logic m_pop_wb
);

  import "DPI-C" function void sme_perf_sample(
    input int dram,
    input int counter,
    input int slot,
    input int order,
    input int bankc,
    input int bankm
  );

  import "DPI-C" function void sme_perf_again(
    input int cause,
    input int count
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

  // Handed-back requests by cause, numbered as in sme_tb_perf.h
  logic c_pick_stale;
  logic c_again_other;
  assign c_pick_stale = c_look && c_again && !c_stale && !c_way_hit && !c_mshr_hit && !c_wb_hit &&
      !c_pick_fresh;
  assign c_again_other = c_look && c_again && !c_stale && !c_pick_stale;

  logic [11:0] cause;
  always_comb begin
    cause[0]  = c_look && c_again && c_stale;
    cause[1]  = c_pick_stale;
    cause[2]  = c_again_other;
    cause[3]  = c_look && c_retry && !c_walk_free;
    cause[4]  = c_look && c_retry && c_walk_free;
    cause[5]  = c_ans && c_ans_again && c_ans_retry;
    cause[6]  = c_ans && c_ans_again && c_ans_copy;
    cause[7]  = c_ans && c_ans_again && !c_ans_retry && !c_ans_copy;
    cause[8]  = m_retry && !m_write && !m_way_hit;
    cause[9]  = m_retry && !m_write && m_way_hit;
    cause[10] = m_retry && m_write;
    cause[11] = m_pop_retry;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      sme_perf_sample(on_dram, on_counter, on_slot, on_order, int'(bankc_pass), int'(bankm_pass));
      for (int k = 0; k < 12; k++) begin
        if (cause[k]) sme_perf_again(k, 1);
      end
      if (m_pop_wb) sme_perf_again(12, 1);
      if (c_look) sme_perf_again(13, 1);

      // Bank C passes by kind, in the bank's own encoding of tracker 0, install 2, bump 3,
      // search 4 and unpin 5
      if (bankc_pass) sme_perf_again(14 + int'(bankc_kind), 1);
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
    .bankm_pass(u_mcache.u_bankm.t_valid),
    .bankc_kind(u_mcache.u_bankc.t_in),

    .c_look      (u_mcache.u_bankc.u_ans.look_valid),
    .c_again     (u_mcache.u_bankc.u_ans.look_again),
    .c_stale     (u_mcache.u_bankc.d_stale),
    .c_pick_fresh(u_mcache.u_bankc.mshr_pick_fresh),
    .c_way_hit   (u_mcache.u_bankc.d_way_hit),
    .c_mshr_hit  (u_mcache.u_bankc.mshr_hit),
    .c_wb_hit    (u_mcache.u_bankc.wb_hit),
    .c_retry     (u_mcache.u_bankc.u_ans.look_retry),
    .c_walk_free (u_mcache.u_bankc.walk_free),

    .c_ans      (u_mcache.u_bankc.u_ans.a_valid),
    .c_ans_again(u_mcache.u_bankc.u_ans.again),
    .c_ans_retry(u_mcache.u_bankc.u_ans.a_retry),
    .c_ans_copy (u_mcache.u_bankc.u_ans.a_copy),

    .m_retry    (u_mcache.u_bankm.u_ans.retry_append),
    .m_write    (u_mcache.u_bankm.d_req.write),
    .m_way_hit  (u_mcache.u_bankm.d_way_hit),
    .m_pop_retry(u_mcache.u_bankm.u_ans.retry_pop),
    .m_pop_wb   (u_mcache.u_bankm.u_ans.wb_go)
);
