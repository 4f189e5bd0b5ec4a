// Tracker entry table. Every entry holds the state recorded at allocation and a
// small state machine that the datapaths drive with indexed events. Two forward
// links per entry (same line, same read ID) name the younger request that waits
// on it, so a finishing entry wakes its successor without a search.
module sme_trk_ent
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_BQ = 64,
    localparam int unsigned IDX_W = $clog2(NUM_TRK),
    localparam int unsigned BQ_W = $clog2(NUM_BQ)
) (
    input logic clk,
    input logic rst_n,

    // Allocation
    input logic                    acc_rd_valid,
    input logic        [IDX_W-1:0] acc_rd_idx,
    // verilator lint_off UNUSEDSIGNAL
    // Reject, drop, strobes and data are decoded by the caller
    input sme_rd_req_t             acc_rd_req,
    input logic                    acc_rd_reject,
    input logic                    acc_wr_valid,
    input logic        [IDX_W-1:0] acc_wr_idx,
    input sme_wr_req_t             acc_wr_req,
    // verilator lint_on UNUSEDSIGNAL
    input logic                    acc_wr_rmw,
    input logic        [ BQ_W-1:0] acc_wr_bq,

    // Link results
    input logic               link_rd_valid,
    input logic [  IDX_W-1:0] link_rd_idx,
    input logic               link_rd_wait,
    input logic               link_rd_head,
    input logic [NUM_TRK-1:0] link_rd_lpred,
    input logic [NUM_TRK-1:0] link_rd_ipred,
    input logic               link_wr_valid,
    input logic [  IDX_W-1:0] link_wr_idx,
    input logic               link_wr_wait,
    input logic [NUM_TRK-1:0] link_wr_lpred,

    // Wake from the posted-write table
    input logic             pwt_wake_valid,
    input logic [IDX_W-1:0] pwt_wake_idx,

    // Picks
    input logic [NUM_TRK-1:0] pick_ar,
    input logic [NUM_TRK-1:0] pick_tw,
    input logic [NUM_TRK-1:0] pick_wsel,
    input logic [NUM_TRK-1:0] pick_redo,
    input logic [NUM_TRK-1:0] pick_rsp,

    // Datapath events
    input logic                      direct_valid,
    input logic          [IDX_W-1:0] direct_idx,
    input logic                      rrb_valid,
    input logic          [IDX_W-1:0] rrb_idx,
    input sme_rrb_kind_e             rrb_kind,
    input logic                      rrb_rmw,
    input logic                      park_valid,
    input logic          [IDX_W-1:0] park_idx,
    input logic                      tw_rsp_valid,
    input logic          [IDX_W-1:0] tw_rsp_idx,
    input logic                      wr_rsp_valid,
    input logic          [IDX_W-1:0] wr_rsp_idx,
    input logic                      post_valid,
    input logic          [IDX_W-1:0] post_idx,
    input logic                      rsp_done_valid,
    input logic          [IDX_W-1:0] rsp_done_idx,
    input logic                      id_wake_valid,
    input logic          [IDX_W-1:0] id_wake_idx,

    // Integrity state
    input  logic [NUM_TRK-1:0] g_ready,
    input  logic [NUM_TRK-1:0] g_pend,
    output logic [NUM_TRK-1:0] g_start,
    output logic [NUM_TRK-1:0] g_start_inc,
    output logic [NUM_TRK-1:0] g_start_keep,
    input  logic [NUM_TRK-1:0] g_again,
    output logic [NUM_TRK-1:0] g_again_go,

    // Page hold: lines that would start now, and the hold's answer
    output logic [NUM_TRK-1:0] hold_go,
    input  logic [NUM_TRK-1:0] hold_block,
    input  logic [NUM_TRK-1:0] hold_held,
    input  logic [NUM_TRK-1:0] hold_retry,
    input  logic [NUM_TRK-1:0] hold_keep,
    input  logic [NUM_TRK-1:0] hold_ar,

    // Entry state
    output sme_trk_st_e [NUM_TRK-1:0]            e_state,
    output sme_line_t   [NUM_TRK-1:0]            e_line,
    output sme_keyid_t  [NUM_TRK-1:0]            e_keyid,
    output sme_axi_id_t [NUM_TRK-1:0]            e_axi_id,
    output logic        [NUM_TRK-1:0][ BQ_W-1:0] e_bq,
    output logic        [NUM_TRK-1:0]            e_valid,
    output logic        [NUM_TRK-1:0]            e_wr,
    output logic        [NUM_TRK-1:0]            e_xts,
    output logic        [NUM_TRK-1:0]            e_gcm,
    output logic        [NUM_TRK-1:0]            e_rmw,
    output logic        [NUM_TRK-1:0]            e_last,
    output logic        [NUM_TRK-1:0]            e_poison,
    output logic        [NUM_TRK-1:0]            e_err,
    output logic        [NUM_TRK-1:0]            e_reject,
    output logic        [NUM_TRK-1:0]            e_has_tw,
    output logic        [NUM_TRK-1:0]            e_tw_pend,
    output logic        [NUM_TRK-1:0]            e_llive,
    output logic        [NUM_TRK-1:0]            e_lsucc_valid,
    output logic        [NUM_TRK-1:0][IDX_W-1:0] e_lsucc,
    output logic        [NUM_TRK-1:0]            e_isucc_valid,
    output logic        [NUM_TRK-1:0][IDX_W-1:0] e_isucc,
    output logic        [NUM_TRK-1:0]            e_id_live,

    // Picker requests
    output logic [NUM_TRK-1:0] req_ar,
    output logic [2:0] rd_issue_push,
    output logic [2:0][IDX_W-1:0] rd_issue_idx,
    output logic [1:0] tw_push,
    output logic [1:0][IDX_W-1:0] tw_push_idx,
    output logic [NUM_TRK-1:0] req_tw,
    output logic [NUM_TRK-1:0] req_wsel_byp,
    output logic [NUM_TRK-1:0] req_wsel_xts,
    output logic [NUM_TRK-1:0] req_wsel_rmw,
    output logic [NUM_TRK-1:0] req_wsel_fwd,
    output logic [NUM_TRK-1:0] req_wsel_gcm,
    output logic [NUM_TRK-1:0] req_redo,
    output logic [NUM_TRK-1:0] req_rsp,
    output logic [NUM_TRK-1:0] rsp_ready,

    // Line finished through the read return buffer this cycle
    output logic [NUM_TRK-1:0] fin_now,
    output logic               fail_valid,
    output logic [  IDX_W-1:0] fail_idx
);

  sme_trk_st_e [NUM_TRK-1:0] state_q;
  logic [NUM_TRK-1:0][IDX_W-1:0] lsucc_q;
  logic [NUM_TRK-1:0][IDX_W-1:0] isucc_q;
  logic [NUM_TRK-1:0] tw_need_q;
  logic [NUM_TRK-1:0] ihead_q;

  logic rrb_finish;
  logic line_wake_valid;
  logic [IDX_W-1:0] line_wake_idx;

  // Where a line goes once it may: reads and partial writes to DRAM, full GCM writes to
  // their counter, other writes to the cipher or the DRAM queue
  function automatic sme_trk_st_e go_state(logic [IDX_W-1:0] i);
    if (e_rmw[i] || !e_wr[i]) begin
      return SME_TST_AR;
    end else if (e_gcm[i]) begin
      return SME_TST_META;
    end
    return SME_TST_WSEL;
  endfunction

  assign e_state = state_q;
  assign e_lsucc = lsucc_q;
  assign e_isucc = isucc_q;

  // Finishing line and its successors
  assign rrb_finish = rrb_valid &&
      ((rrb_kind == SME_RRB_DATA) || (rrb_kind == SME_RRB_ERR) ||
       ((rrb_kind == SME_RRB_PLAIN) && !rrb_rmw));
  assign fail_valid = rrb_valid && (rrb_kind == SME_RRB_ERR) && rrb_rmw;
  assign fail_idx = rrb_idx;

  assign line_wake_valid = rrb_finish && e_lsucc_valid[rrb_idx];
  assign line_wake_idx = lsucc_q[rrb_idx];

  // Tweak requests in acceptance order
  assign tw_push[0] = acc_rd_valid && !acc_rd_reject && (acc_rd_req.mode == SME_MODE_XTS);
  assign tw_push_idx[0] = acc_rd_idx;
  assign tw_push[1] = acc_wr_valid && (acc_wr_req.mode == SME_MODE_XTS);
  assign tw_push_idx[1] = acc_wr_idx;

  // Reads that may go to DRAM now, in the order they became ready. A read of a held page
  // waits and later asks the picker instead.
  assign rd_issue_push[0] = link_rd_valid && !link_rd_wait && !e_reject[link_rd_idx] &&
      !hold_block[link_rd_idx];
  assign rd_issue_idx[0] = link_rd_idx;
  assign rd_issue_push[1] = line_wake_valid && !e_wr[line_wake_idx] && !hold_block[line_wake_idx];
  assign rd_issue_idx[1] = line_wake_idx;
  assign rd_issue_push[2] = pwt_wake_valid && !e_wr[pwt_wake_idx] && !hold_block[pwt_wake_idx];
  assign rd_issue_idx[2] = pwt_wake_idx;

  // Counter requests of GCM lines, in the cycle they may go and when a partial write's
  // read has passed. A counter request handed back by the cache goes again at once if
  // it is a read, or a partial write's read from the pick of its DRAM read on, because
  // that data must be checked under the counter it was written with. Any other write
  // has not taken a counter and goes through the page hold again.
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      logic may_go;
      logic rmw_pass;
      logic rmw_read_out;
      logic again_hold;
      may_go = ((state_q[i] == SME_TST_LINK) &&
                ((link_rd_valid && (link_rd_idx == IDX_W'(i)) && !link_rd_wait && !e_reject[i]) ||
                 (link_wr_valid && (link_wr_idx == IDX_W'(i)) && !link_wr_wait))) ||
          ((state_q[i] == SME_TST_HAZ) &&
           ((line_wake_valid && (line_wake_idx == IDX_W'(i))) ||
            (pwt_wake_valid && (pwt_wake_idx == IDX_W'(i)))));
      rmw_pass = (state_q[i] == SME_TST_DEC) && e_rmw[i] && rrb_valid &&
          (rrb_idx == IDX_W'(i)) && (rrb_kind != SME_RRB_ERR);
      rmw_read_out = e_rmw[i] && (pick_ar[i] || (state_q[i] == SME_TST_DRAM) ||
          (state_q[i] == SME_TST_PARK) || (state_q[i] == SME_TST_DEC));
      again_hold = g_again[i] && e_wr[i] && !rmw_read_out;
      hold_go[i] = e_gcm[i] && (may_go || rmw_pass || again_hold);
      g_start[i] = (e_gcm[i] && (may_go || rmw_pass) && !hold_block[i]) || hold_retry[i];
      g_again_go[i] = g_again[i] && !(again_hold && hold_block[i]);
      g_start_keep[i] = hold_retry[i] && hold_keep[i];
      if (hold_retry[i]) begin
        g_start_inc[i] = e_wr[i] && (state_q[i] == SME_TST_META);
      end else begin
        g_start_inc[i] = e_wr[i] && (rmw_pass || !e_rmw[i]);
      end
    end
  end

  always_comb begin
    fin_now = '0;
    if (rrb_finish) begin
      fin_now[rrb_idx] = 1'b1;
    end
  end

  // Picker requests
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      e_valid[i] = (state_q[i] != SME_TST_FREE);
      req_ar[i] = (state_q[i] == SME_TST_AR) && !hold_held[i] &&
          ((e_rmw[i] && (e_has_tw[i] || e_gcm[i])) || hold_ar[i]);
      req_tw[i] = tw_need_q[i];
      req_wsel_byp[i] = (state_q[i] == SME_TST_WSEL) && !e_xts[i] && !e_gcm[i];
      req_wsel_xts[i] = (state_q[i] == SME_TST_WSEL) && e_xts[i] && e_has_tw[i] && !e_rmw[i];
      req_wsel_gcm[i] = (state_q[i] == SME_TST_WSEL) && e_gcm[i] && !e_rmw[i];
      req_wsel_rmw[i] = (state_q[i] == SME_TST_WSEL) && e_rmw[i] && (e_has_tw[i] || e_gcm[i]);
      req_wsel_fwd[i] = (state_q[i] == SME_TST_WSEL) && e_xts[i] && !e_has_tw[i] && !e_rmw[i];
      req_redo[i] = (state_q[i] == SME_TST_PARK) && (e_has_tw[i] || (e_gcm[i] && g_ready[i]));
      rsp_ready[i] = (state_q[i] == SME_TST_DONE) && !e_tw_pend[i] && !tw_need_q[i] &&
          !(e_gcm[i] && g_pend[i]);
      req_rsp[i] = rsp_ready[i] && ihead_q[i];
      // A read leaves its ID chain once its beat is picked and its successor woken
      e_id_live[i] = e_valid[i] && !e_wr[i] && (state_q[i] != SME_TST_RSP);
    end
  end

  // Fields recorded at allocation
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (acc_rd_valid && (acc_rd_idx == IDX_W'(i))) begin
        e_line[i]   <= acc_rd_req.line;
        e_keyid[i]  <= acc_rd_req.keyid;
        e_axi_id[i] <= acc_rd_req.axi_id;
        e_xts[i]    <= (acc_rd_req.mode == SME_MODE_XTS);
        e_gcm[i]    <= (acc_rd_req.mode == SME_MODE_GCM);
        e_last[i]   <= acc_rd_req.last;
        e_wr[i]     <= 1'b0;
        e_rmw[i]    <= 1'b0;
        e_poison[i] <= 1'b0;
        e_bq[i]     <= '0;
        e_reject[i] <= acc_rd_reject;
      end else if (acc_wr_valid && (acc_wr_idx == IDX_W'(i))) begin
        e_line[i]   <= acc_wr_req.line;
        e_keyid[i]  <= acc_wr_req.keyid;
        e_axi_id[i] <= acc_wr_req.axi_id;
        e_xts[i]    <= (acc_wr_req.mode == SME_MODE_XTS);
        e_gcm[i]    <= (acc_wr_req.mode == SME_MODE_GCM);
        e_last[i]   <= acc_wr_req.last;
        e_wr[i]     <= 1'b1;
        e_rmw[i]    <= acc_wr_rmw;
        e_poison[i] <= acc_wr_req.poison;
        e_bq[i]     <= acc_wr_bq;
        e_reject[i] <= 1'b0;
      end
      if (link_rd_lpred[i]) begin
        lsucc_q[i] <= link_rd_idx;
      end else if (link_wr_lpred[i]) begin
        lsucc_q[i] <= link_wr_idx;
      end
      if (link_rd_ipred[i]) begin
        isucc_q[i] <= link_rd_idx;
      end
    end
  end

  // Entry state machines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= '{default: SME_TST_FREE};
      tw_need_q     <= '0;
      e_tw_pend     <= '0;
      e_has_tw      <= '0;
      e_llive       <= '0;
      e_lsucc_valid <= '0;
      e_isucc_valid <= '0;
      ihead_q       <= '0;
      e_err         <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        logic is_rd_acc;
        logic is_wr_acc;
        logic woken;
        is_rd_acc = acc_rd_valid && (acc_rd_idx == IDX_W'(i));
        is_wr_acc = acc_wr_valid && (acc_wr_idx == IDX_W'(i));
        woken = (line_wake_valid && (line_wake_idx == IDX_W'(i))) ||
                (pwt_wake_valid && (pwt_wake_idx == IDX_W'(i)));

        if (is_rd_acc || is_wr_acc) begin
          state_q[i] <= SME_TST_LINK;
          tw_need_q[i] <= is_rd_acc ? tw_push[0] : tw_push[1];
          e_tw_pend[i] <= 1'b0;
          e_has_tw[i] <= 1'b0;
          e_llive[i] <= is_rd_acc ? !acc_rd_reject : 1'b1;
          e_lsucc_valid[i] <= 1'b0;
          e_isucc_valid[i] <= 1'b0;
          ihead_q[i] <= 1'b0;
          e_err[i] <= is_rd_acc && acc_rd_reject;
        end else begin
          // Links written by younger requests
          if (link_rd_lpred[i] || link_wr_lpred[i]) begin
            e_lsucc_valid[i] <= 1'b1;
          end
          if (link_rd_ipred[i]) begin
            e_isucc_valid[i] <= 1'b1;
          end
          if (id_wake_valid && (id_wake_idx == IDX_W'(i))) begin
            ihead_q[i] <= 1'b1;
          end

          // Tweaks
          if (pick_tw[i]) begin
            tw_need_q[i] <= 1'b0;
            e_tw_pend[i] <= 1'b1;
          end
          if (tw_rsp_valid && (tw_rsp_idx == IDX_W'(i))) begin
            e_tw_pend[i] <= 1'b0;
            e_has_tw[i]  <= 1'b1;
          end

          unique case (state_q[i])
            SME_TST_LINK: begin
              if (link_rd_valid && (link_rd_idx == IDX_W'(i))) begin
                ihead_q[i] <= link_rd_head;
                if (e_reject[i]) begin
                  state_q[i] <= SME_TST_DONE;
                end else begin
                  state_q[i] <= link_rd_wait ? SME_TST_HAZ : SME_TST_AR;
                end
              end else if (link_wr_valid && (link_wr_idx == IDX_W'(i))) begin
                if (link_wr_wait) begin
                  state_q[i] <= SME_TST_HAZ;
                end else begin
                  state_q[i] <= go_state(IDX_W'(i));
                end
              end
            end
            SME_TST_HAZ: begin
              if (woken) begin
                state_q[i] <= go_state(IDX_W'(i));
              end
            end
            SME_TST_AR: begin
              if (pick_ar[i]) begin
                state_q[i] <= SME_TST_DRAM;
              end
            end
            SME_TST_DRAM: begin
              if (direct_valid && (direct_idx == IDX_W'(i))) begin
                state_q[i] <= SME_TST_DEC;
              end else if (park_valid && (park_idx == IDX_W'(i))) begin
                state_q[i] <= SME_TST_PARK;
              end else if (rrb_valid && (rrb_idx == IDX_W'(i))) begin
                unique case (rrb_kind)
                  SME_RRB_ERR: begin
                    e_llive[i] <= 1'b0;
                    e_err[i]   <= 1'b1;
                    state_q[i] <= e_rmw[i] ? SME_TST_FREE : SME_TST_DONE;
                  end
                  default: begin
                    e_llive[i] <= 1'b0;
                    state_q[i] <= SME_TST_DONE;
                  end
                endcase
              end
            end
            SME_TST_PARK: begin
              if (pick_redo[i]) begin
                state_q[i] <= SME_TST_DEC;
              end
            end
            SME_TST_DEC: begin
              if (rrb_valid && (rrb_idx == IDX_W'(i))) begin
                if (rrb_kind == SME_RRB_ERR) begin
                  e_llive[i] <= 1'b0;
                  e_err[i]   <= 1'b1;
                  state_q[i] <= e_rmw[i] ? SME_TST_FREE : SME_TST_DONE;
                end else if (e_rmw[i]) begin
                  state_q[i] <= e_gcm[i] ? SME_TST_META : SME_TST_WSEL;
                end else begin
                  e_llive[i] <= 1'b0;
                  state_q[i] <= SME_TST_DONE;
                end
              end
            end
            // A held write still shows the counter result of its last request, which is a
            // partial write's read or the entry's previous line, so it waits for its retry.
            SME_TST_META: begin
              if (rrb_valid && (rrb_idx == IDX_W'(i))) begin
                e_llive[i] <= 1'b0;
                e_err[i]   <= 1'b1;
                state_q[i] <= SME_TST_FREE;
              end else if (g_ready[i] && !hold_held[i]) begin
                state_q[i] <= SME_TST_WSEL;
              end
            end
            SME_TST_DONE: begin
              if (pick_rsp[i]) begin
                state_q[i] <= SME_TST_RSP;
              end
            end
            SME_TST_RSP: begin
              if (rsp_done_valid && (rsp_done_idx == IDX_W'(i))) begin
                state_q[i] <= SME_TST_FREE;
              end
            end
            SME_TST_WSEL: begin
              if (pick_wsel[i]) begin
                state_q[i] <= e_xts[i] ? SME_TST_ENC : SME_TST_OUTQ;
              end
            end
            SME_TST_ENC: begin
              if (wr_rsp_valid && (wr_rsp_idx == IDX_W'(i))) begin
                state_q[i] <= SME_TST_OUTQ;
              end
            end
            SME_TST_OUTQ: begin
              if (post_valid && (post_idx == IDX_W'(i))) begin
                e_llive[i] <= 1'b0;
                state_q[i] <= SME_TST_FREE;
              end
            end
            default: ;
          endcase
        end
      end
    end
  end

endmodule
