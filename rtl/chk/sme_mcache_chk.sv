// Assertions bound into sme_mcache
module sme_mcache_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned META_KB = SME_META_KB_MAX,
    localparam int unsigned SETS    = META_KB,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned TAGF_W  = SME_LINE_W - SET_W,
    localparam int unsigned CNT_W   = $clog2(SME_MSHRS + 1)
) (
    input logic clk,
    input logic rst_n,

    sme_dram_if.client dram,
    sme_walk_if.cache  walk,
    sme_meta_if.cache  meta,

    input sme_mshr_state_e                       m_state    [SME_MSHRS],
    input sme_line_t                             m_line     [SME_MSHRS],
    input logic            [      SME_MSHRS-1:0] m_mac,
    input logic            [                3:0] m_deps     [SME_MSHRS],
    input logic            [           WAYS-1:0] c_valid    [     SETS],
    input logic            [WAYS*(TAGF_W+3)-1:0] c_rows     [     SETS],
    input logic            [                7:0] b_mask     [     SETS][WAYS],
    input logic            [    WAYS*TAGF_W-1:0] b_rows     [     SETS],
    input sme_wb_state_e                         w_state    [   SME_WB],
    input sme_line_t                             w_line     [   SME_WB],
    input logic                                  c_install,
    input sme_mshr_idx_t                         c_l_mshr,
    input logic            [      SME_MSHRS-1:0] c_hold,
    input logic                                  c_minor,
    input sme_mshr_idx_t                         c_minor_idx,
    input logic            [      SME_MSHRS-1:0] m_free,
    input logic            [          CNT_W-1:0] c_reserved,
    input logic                                  unpin_valid,
    input logic                                  unpin_held,
    input logic                                  unpin_taken
);

  function automatic logic in_bank_c(sme_line_t line);
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (c_valid[line[SET_W-1:0]][w] &&
          c_rows[line[SET_W-1:0]][TAGF_W*w+:TAGF_W] == line[SME_LINE_W-1:SET_W])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic in_bank_m(sme_line_t line);
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (b_mask[line[SET_W-1:0]][w] != '0 &&
          b_rows[line[SET_W-1:0]][TAGF_W*w+:TAGF_W] == line[SME_LINE_W-1:SET_W]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // One on-chip copy: no line in two MSHRs, an MSHR and a way, a write-back entry and
  // anything else, or two ways of one set
  logic copy_mshr;
  logic copy_wb;
  logic copy_way;
  always_comb begin
    copy_mshr = 1'b0;
    copy_wb   = 1'b0;
    copy_way  = 1'b0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (m_state[x] != SME_MSHR_FREE) begin
        if (m_mac[x] ? in_bank_m(m_line[x]) : in_bank_c(m_line[x])) copy_mshr = 1'b1;
        for (int unsigned y = x + 1; y < SME_MSHRS; y++) begin
          if (m_state[y] != SME_MSHR_FREE && m_line[y] == m_line[x]) copy_mshr = 1'b1;
        end
        for (int unsigned e = 0; e < SME_WB; e++) begin
          if (w_state[e] != SME_WB_FREE && w_line[e] == m_line[x]) copy_wb = 1'b1;
        end
      end
    end
    for (int unsigned e = 0; e < SME_WB; e++) begin
      if (w_state[e] != SME_WB_FREE) begin
        if ((e < SME_WB_BANK) ? in_bank_c(w_line[e]) : in_bank_m(w_line[e])) copy_wb = 1'b1;
        for (int unsigned f = e + 1; f < SME_WB; f++) begin
          if (w_state[f] != SME_WB_FREE && w_line[f] == w_line[e]) copy_wb = 1'b1;
        end
      end
    end
    for (int unsigned s = 0; s < SETS; s++) begin
      for (int unsigned v = 0; v < WAYS; v++) begin
        for (int unsigned u = v + 1; u < WAYS; u++) begin
          if (c_valid[s][v] && c_valid[s][u] &&
              c_rows[s][TAGF_W*v+:TAGF_W] == c_rows[s][TAGF_W*u+:TAGF_W])
            copy_way = 1'b1;
          if (b_mask[s][v] != '0 && b_mask[s][u] != '0 &&
              b_rows[s][TAGF_W*v+:TAGF_W] == b_rows[s][TAGF_W*u+:TAGF_W])
            copy_way = 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_one_copy_mshr :
  assert property (!copy_mshr);
  a_one_copy_wb :
  assert property (!copy_wb);
  a_one_copy_way :
  assert property (!copy_way);

  // Trust: a way is installed only from a verified MSHR that no walk anchors on
  a_install_verified :
  assert property (c_install |-> m_state[c_l_mshr] == SME_MSHR_VERIFIED && m_deps[c_l_mshr] == '0);
  // Bank C's wait lists: an install leaves no request behind on its MSHR's list, and a
  // minor is written only into a verified counter line
  a_install_list_done :
  assert property (c_install |-> !c_hold[c_l_mshr]);
  a_minor_verified :
  assert property (c_minor |-> m_state[c_minor_idx] == SME_MSHR_VERIFIED && !m_mac[c_minor_idx]);
  for (genvar x = 0; x < SME_MSHRS; x++) begin : g_failed_list
    a_failed_list_done :
    assert property (m_state[x] == SME_MSHR_FAILED && c_hold[x] |=> m_state[x] != SME_MSHR_FREE);
  end

  a_verify_arrived :
  assert property ((walk.mshr_verify & ~walk.mshr_arrived) == '0);
  a_verify_not_mac :
  assert property ((walk.mshr_verify & m_mac) == '0);
  a_release_counted :
  assert property (walk.release_valid |-> m_deps[walk.release_mshr] != '0);

  // Every MSHR that bank C has reserved for a search is free
  a_reserved_free :
  assert property ($countones(m_free) >= int'(c_reserved));

  // Bank C holds one unpin until its pass, so a second one must not arrive before
  a_unpin_room :
  assert property (unpin_valid |-> !unpin_held || unpin_taken);


  // DRAM handshakes: stable until taken, and every response has its owner
  a_ar_stable :
  assert property (dram.ar_valid && !dram.ar_ready |=> dram.ar_valid && $stable(
      dram.ar_idx
  ) && $stable(
      dram.ar_line
  ));
  a_w_stable :
  assert property (dram.w_valid && !dram.w_ready |=> dram.w_valid && $stable(
      dram.w_idx
  ) && $stable(
      dram.w_line
  ) && $stable(
      dram.w_data
  ));
  a_r_owner :
  assert property (dram.r_valid |-> m_state[sme_mshr_idx_t'(dram.r_idx)] == SME_MSHR_FETCH);
  a_b_owner :
  assert property (dram.b_valid |-> w_state[sme_wb_idx_t'(dram.b_idx)] == SME_WB_SENT);

  // Known responses
  a_ctr_rsp_valid_known :
  assert property (!$isunknown(meta.ctr_rsp_valid));
  a_ctr_rsp_known :
  assert property (meta.ctr_rsp_valid |-> !$isunknown({meta.ctr_rsp_entry, meta.ctr_rsp_fail}));
  a_ctr_ans_valid_known :
  assert property (!$isunknown(meta.ctr_ans_valid));
  a_ctr_ans_known :
  assert property (meta.ctr_ans_valid |-> !$isunknown(
      {meta.ctr_ans_entry, meta.ctr_ans_fail, meta.ctr_ans_again}
  ));
  a_ctr_answer_once :
  assert property (meta.ctr_rsp_valid && meta.ctr_ans_valid |->
      meta.ctr_rsp_entry != meta.ctr_ans_entry);
  a_mac_rsp_valid_known :
  assert property (!$isunknown(meta.mac_rsp_valid));
  a_mac_rsp_known :
  assert property (meta.mac_rsp_valid |-> !$isunknown({meta.mac_rsp_entry, meta.mac_rsp_fail}));
  a_ctr_ready_known :
  assert property (!$isunknown({meta.ctr_req_ready, meta.mac_req_ready}));

endmodule

bind sme_mcache sme_mcache_chk #(
    .META_KB(META_KB)
) u_mcache_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .dram       (dram),
    .walk       (walk),
    .meta       (meta),
    .m_state    (m_state),
    .m_line     (m_line),
    .m_mac      (m_mac),
    .m_deps     (m_deps),
    .c_valid    (u_bankc.u_lookup.u_tags.tag_valid),
    .c_rows     (u_bankc.u_lookup.u_tags.u_row.g_array.mem),
    .b_mask     (u_bankm.tag_mask),
    .b_rows     (u_bankm.u_tags.g_array.mem),
    .w_state    (w_state),
    .w_line     (w_line),
    .c_install  (c_install),
    .c_l_mshr   (c_l_mshr),
    .c_hold     (c_mshr_hold),
    .c_minor    (c_mshr_write),
    .c_minor_idx(c_mshr_write_idx),
    .m_free     (m_free),
    .c_reserved (c_reserved),
    .unpin_valid(unpin_valid),
    .unpin_held (u_bankc.u_lookup.up_valid),
    .unpin_taken(u_bankc.u_lookup.sel_unpin)
);
