// Performance counts for the testbench: tracker entries by what they wait on, the passes
// of both metadata banks and what they did, and write-back entries, handed over every clock
module sme_perf_mon
  import sme_pkg::*;
  import sme_meta_pkg::*;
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
    input logic m_pop_wb,

    // Bank C decisions by pass kind
    input logic       d_valid,
    input logic [2:0] d_in,
    input logic       pf_issue,
    input logic       pf_drop,
    input logic       pf_gate,
    input logic       pf_alloc_last,
    input logic       pf_walk_free,
    input logic       pf_chain_room,
    input logic [5:0] pf_mshr_avail,
    input logic [6:0] pf_need,
    input logic [2:0] pf_walks_free,
    input logic       install_nack,
    input logic       bs_again,
    input logic       bs_done,
    input logic       bs_next,
    input logic [1:0] bump_result,
    input logic       ws_wait,
    input logic       ws_retry,
    input logic       ws_restart,
    input logic       unpin_we,
    input logic       unpin_mshr,

    // Joins answered by the walker
    input logic join_valid,
    input logic join_ok,

    // Bank M decisions
    input logic                                       md_valid,
    input logic                                       md_install,
    input logic                                       md_write,
    input logic                                       md_append,
    input logic [$clog2(SME_MSHRS+SME_WB_BANK+1)-1:0] md_append_list,
    input logic                                       md_release,

    // Write-back entries and eviction walks
    input sme_wb_state_e wb_state     [SME_WB],
    input logic          wb_c_alloc,
    input logic          wb_m_alloc,
    input logic          wb_evict_take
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

  // Tracker entries taken and held
  sme_trk_st_e [NUM_TRK-1:0] e_state_last;
  int trk_busy;
  int trk_starts;
  always_ff @(posedge clk) e_state_last <= e_state;
  always_comb begin
    trk_busy   = 0;
    trk_starts = 0;
    for (int i = 0; i < NUM_TRK; i++) begin
      trk_busy += int'(e_state[i] != SME_TST_FREE);
      trk_starts += int'(e_state[i] != SME_TST_FREE && e_state_last[i] == SME_TST_FREE);
    end
  end

  // Write-back entries by state, bank C's entries first
  int wb_c_busy;
  int wb_c_walking;
  int wb_c_needwalk;
  int wb_c_sent;
  int wb_m_busy;
  always_comb begin
    wb_c_busy = 0;
    wb_c_walking = 0;
    wb_c_needwalk = 0;
    wb_c_sent = 0;
    wb_m_busy = 0;
    for (int unsigned e = 0; e < SME_WB; e++) begin
      if (e < SME_WB_BANK) begin
        wb_c_busy += int'(wb_state[e] != SME_WB_FREE);
        wb_c_walking += int'(wb_state[e] == SME_WB_WALKING);
        wb_c_needwalk += int'(wb_state[e] == SME_WB_NEEDWALK);
        wb_c_sent += int'(wb_state[e] == SME_WB_SENT);
      end else begin
        wb_m_busy += int'(wb_state[e] != SME_WB_FREE);
      end
    end
  end

  // Prefetch drops by the first reason that holds. The room flop of the prefetch unit is
  // taken from the previous clock's counts, so they are registered here the same way.
  logic pf_mshr_room_q;
  logic pf_walks_room_q;
  always_ff @(posedge clk) begin
    pf_mshr_room_q  <= {1'b0, pf_mshr_avail} >= pf_need;
    pf_walks_room_q <= pf_walks_free >= 3'd2;
  end

  logic pf_no_gate;
  logic pf_no_walk;
  logic pf_no_mshr;
  assign pf_no_gate = pf_drop && !pf_gate;
  assign pf_no_walk = pf_drop && pf_gate && (!pf_walks_room_q || !pf_walk_free);
  assign pf_no_mshr = pf_drop && pf_gate && !pf_no_walk &&
      (!pf_mshr_room_q || !pf_chain_room || pf_alloc_last);

  // Decisions of both banks and the walker, numbered as in sme_tb_perf.h from 20
  localparam int unsigned DECISIONS = 22;
  logic [DECISIONS-1:0] decision;
  logic                 c_pf;
  logic                 c_install;
  logic                 c_bump;
  logic                 c_search;
  logic                 c_unpin;
  assign c_pf      = d_valid && d_in == 3'd1;
  assign c_install = d_valid && d_in == 3'd2;
  assign c_bump    = d_valid && d_in == 3'd3;
  assign c_search  = d_valid && d_in == 3'd4;
  assign c_unpin   = d_valid && d_in == 3'd5;

  always_comb begin
    decision[0] = c_pf && !pf_issue && !pf_drop;
    decision[1] = pf_no_gate;
    decision[2] = pf_no_walk;
    decision[3] = pf_no_mshr;
    decision[4] = pf_drop && !pf_no_gate && !pf_no_walk && !pf_no_mshr;
    decision[5] = c_install && install_nack;
    decision[6] = c_bump && bs_again;
    decision[7] = c_bump && bs_done && bump_result == SME_BUMP_WAIT;
    decision[8] = c_bump && bs_done && bump_result == SME_BUMP_JOIN;
    decision[9] = c_bump && bs_next;
    decision[10] = c_search && ws_retry;
    decision[11] = c_search && ws_wait;
    decision[12] = c_search && ws_restart;
    decision[13] = c_unpin && !unpin_we && !unpin_mshr;
    decision[14] = join_valid && !join_ok;
    decision[15] = join_valid && join_ok;
    decision[16] = md_valid && !md_install && !md_write;
    decision[17] = md_valid && !md_install && md_write;
    decision[18] = md_valid && md_install;
    decision[19] = md_valid && !md_install && !md_write && md_append &&
        md_append_list == $bits(md_append_list)'(SME_MSHRS + SME_WB_BANK);
    decision[20] = md_valid && !md_install && md_write && md_append &&
        md_append_list == $bits(md_append_list)'(SME_MSHRS + SME_WB_BANK);
    decision[21] = md_valid && md_install && !md_release;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int k = 0; k < DECISIONS; k++) begin
        if (decision[k]) sme_perf_again(20 + k, 1);
      end
      if (pf_issue) sme_perf_again(42, 1);
      sme_perf_again(43, trk_busy);
      sme_perf_again(44, trk_starts);
      sme_perf_again(45, wb_c_busy);
      sme_perf_again(46, wb_c_walking);
      sme_perf_again(47, wb_c_needwalk);
      sme_perf_again(48, wb_c_sent);
      sme_perf_again(49, wb_m_busy);
      if (wb_c_alloc) sme_perf_again(50, 1);
      if (wb_m_alloc) sme_perf_again(51, 1);
      if (wb_evict_take) sme_perf_again(52, 1);
    end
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
    .m_pop_wb   (u_mcache.u_bankm.u_ans.wb_go),

    .d_valid      (u_mcache.u_bankc.u_decide.d_valid),
    .d_in         (u_mcache.u_bankc.u_decide.d_in),
    .pf_issue     (u_mcache.u_bankc.u_decide.pf_issue),
    .pf_drop      (u_mcache.u_bankc.u_decide.pf_drop),
    .pf_gate      (u_mcache.u_bankc.u_pf.allow_q && u_mcache.u_bankc.u_pf.allow),
    .pf_alloc_last(u_mcache.u_bankc.u_pf.alloc_q),
    .pf_walk_free (u_mcache.u_bankc.u_decide.walk_free),
    .pf_chain_room(u_mcache.u_bankc.u_decide.chain_room),
    .pf_mshr_avail(u_mcache.u_bankc.u_pf.mshr_avail),
    .pf_need      (u_mcache.u_bankc.u_pf.need),
    .pf_walks_free(u_mcache.u_bankc.u_pf.walks_free),
    .install_nack (u_mcache.u_bankc.u_decide.install_nack),
    .bs_again     (u_mcache.u_bankc.u_decide.bs_again),
    .bs_done      (u_mcache.u_bankc.u_decide.bs_done),
    .bs_next      (u_mcache.u_bankc.u_decide.bs_next),
    .bump_result  (u_mcache.u_bankc.u_decide.d_out.bump),
    .ws_wait      (u_mcache.u_bankc.u_decide.ws_wait),
    .ws_retry     (u_mcache.u_bankc.u_decide.ws_retry),
    .ws_restart   (u_mcache.u_bankc.u_decide.ws_restart),
    .unpin_we     (u_mcache.u_bankc.u_decide.unpin_we),
    .unpin_mshr   (u_mcache.u_bankc.u_decide.unpin_mshr),

    .join_valid(u_walk.join_valid),
    .join_ok   (u_walk.join_ok),

    .md_valid      (u_mcache.u_bankm.d_valid),
    .md_install    (u_mcache.u_bankm.d_in),
    .md_write      (u_mcache.u_bankm.d_req.write),
    .md_append     (u_mcache.u_bankm.append),
    .md_append_list(u_mcache.u_bankm.append_list),
    .md_release    (u_mcache.u_bankm.release_mshr),

    .wb_state     (u_mcache.u_wb.state),
    .wb_c_alloc   (u_mcache.u_wb.c_alloc),
    .wb_m_alloc   (u_mcache.u_wb.m_alloc),
    .wb_evict_take(u_mcache.u_wb.evict_take)
);
