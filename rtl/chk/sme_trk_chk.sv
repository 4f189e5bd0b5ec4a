// Assertions bound into sme_trk
module sme_trk_chk
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_PWT = 128,
    parameter int unsigned NUM_BQ = 128,
    parameter int unsigned LQ_DEPTH = 32,
    parameter int unsigned WOQ_DEPTH = 32,
    // Longest wait of a dropped write for the read return buffer. It covers the wait
    // before priority, the passes in flight and, with a full landing queue, the return
    // of every DRAM read already sent at up to 100 cycles of latency.
    parameter int unsigned DROP_BOUND = 512,
    parameter bit MAC_WRITE_ACK = 1'b0,
    localparam int unsigned IDX_W = $clog2(NUM_TRK),
    localparam int unsigned PWT_W = $clog2(NUM_PWT),
    localparam int unsigned BQ_W = $clog2(NUM_BQ)
) (
    input logic clk,
    input logic rst_n,

    sme_run_if.dst      run,
    sme_rd_req_if.dst   rd_req,
    sme_wr_req_if.dst   wr_req,
    sme_rsp_if.src      rsp,
    sme_keyctl_if.trk   keyctl,
    sme_xts_if.trk      xts,
    sme_meta_if.trk     meta,
    sme_ghash_if.client ghash_rd,
    sme_dram_if.client  dram,

    input sme_trk_st_e [          NUM_TRK-1:0] e_state,
    input sme_keyid_t  [          NUM_TRK-1:0] e_keyid,
    input logic        [          NUM_TRK-1:0] e_xts,
    input logic        [          NUM_TRK-1:0] e_gcm,
    input sme_line_t   [          NUM_TRK-1:0] e_line,
    input logic        [          NUM_TRK-1:0] g_pend,
    input logic        [          NUM_TRK-1:0] g_mac_done,
    input logic                                pad_rsp_valid,
    input logic        [            IDX_W-1:0] out_idx,
    input logic        [            IDX_W-1:0] woq_head_idx,
    input logic        [          NUM_TRK-1:0] e_rmw,
    input logic        [          NUM_TRK-1:0] e_tw_pend,
    input logic        [          NUM_TRK-1:0] req_tw,
    input logic        [          NUM_PWT-1:0] p_valid,
    input logic        [$clog2(NUM_TRK+1)-1:0] free_count,

    input logic               link_rd_valid,
    input logic [NUM_TRK-1:0] link_rd_lpred,
    input logic [NUM_PWT-1:0] link_rd_ppred,
    input logic [NUM_TRK-1:0] link_rd_ipred,
    input logic               link_wr_valid,
    input logic               link_wr_head,
    input logic [NUM_TRK-1:0] link_wr_lpred,
    input logic [NUM_PWT-1:0] link_wr_ppred,
    input logic [NUM_TRK-1:0] link_wr_ipred,
    input logic               post_valid,
    input logic [  IDX_W-1:0] post_idx,

    input logic                           lq_push,
    input logic                           lq_pop,
    input logic                           lq_head_valid,
    input logic [ $clog2(LQ_DEPTH+1)-1:0] lq_count,
    input logic                           woq_push,
    input logic                           woq_pop,
    input logic                           woq_head_valid,
    input logic [$clog2(WOQ_DEPTH+1)-1:0] woq_count,
    input logic [$clog2(WOQ_DEPTH+1)-1:0] woq_resv,
    input logic                           eir_push,
    input logic                           eir_in_ready,
    input logic                           gq_push,
    input logic                           gq_in_ready,
    input logic                           cirq_push,
    input logic                           cirq_in_ready,
    input logic                           girq_push,
    input logic                           girq_in_ready,
    input logic [            NUM_TRK-1:0] log_rd_wait,
    input logic [            NUM_TRK-1:0] log_rd_held,
    input logic [            NUM_PWT-1:0] log_wr_wait,
    input logic                           log_rd_fail,
    input logic [              IDX_W-1:0] log_rd_fail_idx,
    input logic                           log_wr_fail,
    input logic [              PWT_W-1:0] log_wr_fail_slot,
    input logic                           bq_open,
    input logic                           bq_open_new,
    input logic [               BQ_W-1:0] bq_tail,
    input logic [               BQ_W-1:0] bq_head,
    input logic [               BQ_W-1:0] bq_post_slot,
    input logic [              PWT_W-1:0] pwt_post_slot,
    input logic [            NUM_TRK-1:0] g_again,
    input logic [            NUM_TRK-1:0] g_again_go,
    input logic                           drop_valid,
    input logic                           drop_take,
    input logic                           drop_force,
    input logic                           release_valid,
    input logic [      SME_TRK_IDX_W-1:0] release_entry,
    input logic [            NUM_TRK-1:0] hold_held,
    input logic                           ptb_rd_en_rd,
    input logic                           ptb_free_wr,
    input logic                           drop_urgent,
    input logic [                    4:0] drop_urgent_wait,
    input logic                           room_any,
    input logic [ $clog2(LQ_DEPTH+1)-1:0] room
);

  logic        [NUM_TRK-1:0] entry_valid;
  logic        [NUM_TRK-1:0] entry_busy;
  logic        [  IDX_W-1:0] dram_r_entry;
  logic        [  IDX_W-1:0] dram_ar_entry;
  logic        [  IDX_W-1:0] tw_rsp_entry;
  logic        [  IDX_W-1:0] rd_rsp_entry;
  logic        [  IDX_W-1:0] wr_rsp_entry;
  logic        [  PWT_W-1:0] dram_b_slot;
  int unsigned               held_count;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      entry_valid[i] = (e_state[i] != SME_TST_FREE);
      entry_busy[i] = entry_valid[i] && (e_keyid[i] == keyctl.hold_keyid) &&
          (((e_state[i] != SME_TST_DONE) && (e_state[i] != SME_TST_RSP)) || e_tw_pend[i] ||
           req_tw[i] || (e_gcm[i] && g_pend[i]));
    end
  end

  assign dram_r_entry  = IDX_W'(dram.r_idx);
  assign dram_ar_entry = IDX_W'(dram.ar_idx);
  assign tw_rsp_entry  = IDX_W'(xts.tw_rsp_entry);
  assign rd_rsp_entry  = IDX_W'(xts.rd_rsp_entry);
  assign wr_rsp_entry  = IDX_W'(xts.wr_rsp_entry);
  assign dram_b_slot   = PWT_W'(dram.b_idx);
  assign held_count    = $countones(log_rd_held);

  logic [NUM_TRK-1:0] held_waiting;
  logic [NUM_TRK-1:0] rmw_read_out;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      held_waiting[i] = (e_state[i] == SME_TST_AR) || (e_state[i] == SME_TST_META);
      rmw_read_out[i] = e_rmw[i] && ((e_state[i] == SME_TST_DRAM) ||
          (e_state[i] == SME_TST_PARK) || (e_state[i] == SME_TST_DEC));
    end
  end

  // What the metadata and hash ports said about each GCM entry since its counter and
  // slot requests, which may be answered in either order
  localparam int unsigned IV_WINDOW = 64;

  logic [NUM_TRK-1:0] chk_inc_q;
  logic [NUM_TRK-1:0] chk_zero_q;
  logic [NUM_TRK-1:0] chk_tag_q;
  logic [NUM_TRK-1:0] chk_slot_q;
  logic [NUM_TRK-1:0] chk_ctr_ok_q;
  logic [NUM_TRK-1:0] chk_mac_ok_q;
  logic [NUM_TRK-1:0][SME_MAJOR_W-1:0] chk_major_q;
  logic [NUM_TRK-1:0][SME_MINOR_W-1:0] chk_minor_q;
  logic [IDX_W-1:0] ctr_req_entry;
  logic [IDX_W-1:0] mac_req_entry;
  logic [IDX_W-1:0] gh_rsp_entry;

  // Answers of both channels, pipeline first, and those that answer something
  logic [1:0] ctr_valid;
  logic [1:0] ctr_done;
  logic [1:0][IDX_W-1:0] ctr_entry;
  logic [1:0][SME_MAJOR_W-1:0] ctr_major;
  logic [1:0][SME_MINOR_W-1:0] ctr_minor;
  logic [1:0] ctr_fail;
  logic [1:0] ctr_overflow;
  logic [1:0] mac_valid;
  logic [1:0] mac_done;
  logic [1:0][IDX_W-1:0] mac_entry;
  logic [1:0][SME_MAC_SLOT_W-1:0] mac_slot;
  logic [1:0] mac_fail;

  typedef struct packed {
    sme_keyid_t keyid;
    sme_line_t line;
    logic [SME_MAJOR_W-1:0] major;
    logic [SME_MINOR_W-1:0] minor;
  } iv_use_t;

  iv_use_t iv_window_q[IV_WINDOW];
  logic [IV_WINDOW-1:0] iv_window_valid_q;
  iv_use_t iv_new;
  logic iv_repeat;

  assign ctr_req_entry = IDX_W'(meta.ctr_req_entry);
  assign mac_req_entry = IDX_W'(meta.mac_req_entry);
  assign gh_rsp_entry  = IDX_W'(ghash_rd.rsp_entry);

  assign ctr_valid     = {meta.ctr_ans_valid, meta.ctr_rsp_valid};
  assign ctr_done      = ctr_valid & ~{meta.ctr_ans_again, meta.ctr_rsp_again};
  assign ctr_entry     = {IDX_W'(meta.ctr_ans_entry), IDX_W'(meta.ctr_rsp_entry)};
  assign ctr_major     = {meta.ctr_ans_major, meta.ctr_rsp_major};
  assign ctr_minor     = {meta.ctr_ans_minor, meta.ctr_rsp_minor};
  assign ctr_fail      = {meta.ctr_ans_fail, meta.ctr_rsp_fail};
  assign ctr_overflow  = {meta.ctr_ans_overflow, meta.ctr_rsp_overflow};
  assign mac_valid     = {meta.mac_ans_valid, meta.mac_rsp_valid};
  assign mac_done      = mac_valid & ~{meta.mac_ans_again, meta.mac_rsp_again};
  assign mac_entry     = {IDX_W'(meta.mac_ans_entry), IDX_W'(meta.mac_rsp_entry)};
  assign mac_slot      = {meta.mac_ans_slot, meta.mac_rsp_slot};
  assign mac_fail      = {meta.mac_ans_fail, meta.mac_rsp_fail};

  // Requests out at the cache, by entry. Every request is answered once, or handed back
  // and sent again, and an entry never has two of one kind out.
  logic [NUM_TRK-1:0] ctr_out_q;
  logic [NUM_TRK-1:0] mac_rd_out_q;
  logic [NUM_TRK-1:0] mac_wr_out_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_out_q    <= '0;
      mac_rd_out_q <= '0;
      mac_wr_out_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (ctr_valid[k]) ctr_out_q[ctr_entry[k]] <= 1'b0;
        if (mac_valid[k]) begin
          mac_rd_out_q[mac_entry[k]] <= 1'b0;
          mac_wr_out_q[mac_entry[k]] <= 1'b0;
        end
      end
      if (meta.ctr_req_valid && meta.ctr_req_ready) ctr_out_q[ctr_req_entry] <= 1'b1;
      if (meta.mac_req_valid && meta.mac_req_ready) begin
        if (meta.mac_req_write) begin
          mac_wr_out_q[mac_req_entry] <= MAC_WRITE_ACK;
        end else begin
          mac_rd_out_q[mac_req_entry] <= 1'b1;
        end
      end
    end
  end


  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_inc_q    <= '0;
      chk_zero_q   <= '0;
      chk_tag_q    <= '0;
      chk_slot_q   <= '0;
      chk_ctr_ok_q <= '0;
      chk_mac_ok_q <= '0;
    end else begin
      if (meta.ctr_req_valid && meta.ctr_req_ready) begin
        chk_inc_q[ctr_req_entry]    <= meta.ctr_req_inc;
        chk_zero_q[ctr_req_entry]   <= 1'b0;
        chk_tag_q[ctr_req_entry]    <= 1'b0;
        chk_ctr_ok_q[ctr_req_entry] <= 1'b0;
      end
      if (meta.mac_req_valid && meta.mac_req_ready && !meta.mac_req_write) begin
        chk_slot_q[mac_req_entry]   <= 1'b0;
        chk_mac_ok_q[mac_req_entry] <= 1'b0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (ctr_done[k]) begin
          chk_zero_q[ctr_entry[k]] <= !ctr_fail[k] && (ctr_major[k] == '0) &&
              (ctr_minor[k] == '0) && !chk_inc_q[ctr_entry[k]];
          chk_ctr_ok_q[ctr_entry[k]] <= !ctr_fail[k];
          chk_major_q[ctr_entry[k]] <= ctr_major[k];
          chk_minor_q[ctr_entry[k]] <= ctr_minor[k];
        end
        if (mac_done[k] && mac_rd_out_q[mac_entry[k]]) begin
          chk_slot_q[mac_entry[k]] <= !mac_slot[k][SME_MAC_RSVD_BIT] &&
              (mac_slot[k][SME_MAC_KEYID_LSB+:SME_KEYID_W] == e_keyid[mac_entry[k]]);
          chk_mac_ok_q[mac_entry[k]] <= !mac_fail[k];
        end
      end
      if (ghash_rd.rsp_valid) begin
        chk_tag_q[gh_rsp_entry] <= ghash_rd.rsp_match;
      end
    end
  end

  // No two DRAM writes of GCM lines in the window use one key ID, line and counter
  assign iv_new = '{
          keyid: e_keyid[woq_head_idx],
          line: e_line[woq_head_idx],
          major: chk_major_q[woq_head_idx],
          minor: chk_minor_q[woq_head_idx]
      };

  always_comb begin
    iv_repeat = 1'b0;
    for (int k = 0; k < IV_WINDOW; k++) begin
      if (iv_window_valid_q[k] && (iv_window_q[k] == iv_new)) begin
        iv_repeat = 1'b1;
      end
    end
  end

  // A GCM write must use the answer to its own incrementing counter request. The one
  // exception is the write released after its page's re-encryption, which asks without an
  // increment and gets minor 0 under the new major.
  logic [NUM_TRK-1:0] chk_released_q;
  logic [NUM_TRK-1:0] chk_fresh_req_q;
  logic [NUM_TRK-1:0] chk_fresh_q;

  // Small builds use only the low bits of the interface's entry field
  logic release_entry_unused;
  assign release_entry_unused = ^release_entry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chk_released_q  <= '0;
      chk_fresh_req_q <= '0;
      chk_fresh_q     <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (e_state[i] == SME_TST_LINK) begin
          chk_released_q[i] <= 1'b0;
          chk_fresh_q[i]    <= 1'b0;
        end
      end
      if (release_valid) begin
        chk_released_q[IDX_W'(release_entry)] <= 1'b1;
      end
      if (meta.ctr_req_valid && meta.ctr_req_ready) begin
        chk_fresh_req_q[ctr_req_entry] <= meta.ctr_req_inc || chk_released_q[ctr_req_entry];
        chk_fresh_q[ctr_req_entry]     <= 1'b0;
      end
      // A released write handed back asks again without an increment
      for (int unsigned k = 0; k < 2; k++) begin
        if (ctr_done[k]) begin
          chk_released_q[ctr_entry[k]] <= 1'b0;
          chk_fresh_q[ctr_entry[k]] <= chk_fresh_req_q[ctr_entry[k]] && !ctr_fail[k] &&
              !(chk_inc_q[ctr_entry[k]] && ctr_overflow[k]);
        end
      end
    end
  end

  // A key update brings new key material, and a region build needs fresh keys for every
  // GCM key ID, so counters that start again from zero then use new keys. The window forgets
  // the writes of a key ID under update.
  logic [IV_WINDOW-1:0] iv_window_keep;

  always_comb begin
    for (int k = 0; k < IV_WINDOW; k++) begin
      iv_window_keep[k] = !(keyctl.hold_valid && (iv_window_q[k].keyid == keyctl.hold_keyid));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iv_window_valid_q <= '0;
    end else if (dram.w_valid && dram.w_ready && e_gcm[woq_head_idx]) begin
      iv_window_valid_q <= {iv_window_valid_q[IV_WINDOW-2:0] & iv_window_keep[IV_WINDOW-2:0], 1'b1};
    end else begin
      iv_window_valid_q <= iv_window_valid_q & iv_window_keep;
    end
  end

  always_ff @(posedge clk) begin
    if (dram.w_valid && dram.w_ready && e_gcm[woq_head_idx]) begin
      iv_window_q[0] <= iv_new;
      for (int k = 1; k < IV_WINDOW; k++) begin
        iv_window_q[k] <= iv_window_q[k-1];
      end
    end
  end

  // DRAM write errors owed to a B. Each B slot counts its bursts, and a posted line
  // remembers its burst by slot and count. An error seen by the tracker (a clock after the
  // DRAM port) before its burst's B is first offered must make that B SLVERR.
  int unsigned                         bq_gen      [ NUM_BQ];
  logic        [ NUM_BQ-1:0]           bq_offered;
  logic        [ NUM_BQ-1:0]           bq_owed;
  logic        [NUM_PWT-1:0][BQ_W-1:0] pw_bq;
  int unsigned                         pw_gen      [NUM_PWT];
  logic                                werr1_valid;
  logic        [   BQ_W-1:0]           werr1_bq;
  int unsigned                         werr1_gen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_offered  <= '0;
      bq_owed     <= '0;
      werr1_valid <= 1'b0;
      for (int s = 0; s < NUM_BQ; s++) bq_gen[s] <= 0;
    end else begin
      werr1_valid <= dram.b_valid && (dram.b_resp != SME_RESP_OKAY);
      werr1_bq    <= pw_bq[dram_b_slot];
      werr1_gen   <= pw_gen[dram_b_slot];
      if (werr1_valid && (bq_gen[werr1_bq] == werr1_gen) && !bq_offered[werr1_bq] &&
          !(rsp.b_valid && (bq_head == werr1_bq))) begin
        bq_owed[werr1_bq] <= 1'b1;
      end
      if (rsp.b_valid) begin
        bq_offered[bq_head] <= 1'b1;
      end
      if (bq_open_new) begin
        bq_gen[bq_tail]     <= bq_gen[bq_tail] + 1;
        bq_offered[bq_tail] <= 1'b0;
        bq_owed[bq_tail]    <= 1'b0;
      end
      if (post_valid) begin
        pw_bq[pwt_post_slot]  <= bq_post_slot;
        pw_gen[pwt_post_slot] <= bq_gen[bq_post_slot];
      end
    end
  end

  // Cycles the head of the dropped writes has waited
  logic [$clog2(DROP_BOUND+2)-1:0] drop_wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_wait_q <= '0;
    end else if (!drop_valid || drop_take) begin
      drop_wait_q <= '0;
    end else if (32'(drop_wait_q) <= DROP_BOUND) begin
      drop_wait_q <= drop_wait_q + 1'b1;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Answers of the metadata cache, on either channel
  for (genvar k = 0; k < 2; k++) begin : g_answer_chk
    assert property (ctr_valid[k] |-> ctr_out_q[ctr_entry[k]]);
    assert property (ctr_valid[k] |-> e_gcm[ctr_entry[k]] && entry_valid[ctr_entry[k]]);
  end

  // Slot writes are answered only when the cache is built to answer them
  for (genvar k = 0; k < 2; k++) begin : g_slot_answer_chk
    assert property (mac_valid[k] |-> mac_rd_out_q[mac_entry[k]] || mac_wr_out_q[mac_entry[k]]);
  end

  assert property (meta.ctr_req_valid && meta.ctr_req_ready |-> !ctr_out_q[ctr_req_entry]);
  assert property (meta.mac_req_valid && meta.mac_req_ready |->
                   !mac_rd_out_q[mac_req_entry] && !mac_wr_out_q[mac_req_entry]);
  assert property (&ctr_valid |-> ctr_entry[0] != ctr_entry[1]);
  assert property (&mac_valid |-> mac_entry[0] != mac_entry[1]);

  // Known handshakes
  a_valid_known :
  assert property (!$isunknown(
      {
        rd_req.ready,
        wr_req.ready,
        rsp.r_valid,
        rsp.b_valid,
        dram.ar_valid,
        dram.w_valid,
        xts.tw_valid,
        xts.rd_valid,
        xts.wr_valid,
        keyctl.trk_busy
      }
  ));

  // Nothing accepted while the engine does not run
  a_rd_ready_run :
  assert property (rd_req.ready |-> run.run);
  a_wr_ready_run :
  assert property (wr_req.ready |-> run.run);

  // DRAM write errors owed to a B
  a_b_dram_err :
  assert property (rsp.b_valid && bq_owed[bq_head] |-> rsp.b_resp == SME_RESP_SLVERR);

  // Outputs hold until taken
  a_r_hold :
  assert property (rsp.r_valid && !rsp.r_ready |=> rsp.r_valid && $stable(
      {rsp.r_id, rsp.r_data, rsp.r_resp, rsp.r_last, rsp.r_poison}
  ));
  a_b_hold :
  assert property (rsp.b_valid && !rsp.b_ready |=> rsp.b_valid && $stable({rsp.b_id, rsp.b_resp}));
  a_ar_hold :
  assert property (dram.ar_valid && !dram.ar_ready |=> dram.ar_valid && $stable(
      {dram.ar_idx, dram.ar_line}
  ));
  a_w_hold :
  assert property (dram.w_valid && !dram.w_ready |=> dram.w_valid && $stable(
      {dram.w_idx, dram.w_line, dram.w_data, dram.w_strb, dram.w_poison}
  ));
  a_tw_hold :
  assert property (xts.tw_valid && !xts.tw_ready |=> xts.tw_valid && $stable(
      {xts.tw_entry, xts.tw_keyid, xts.tw_line}
  ));
  a_xrd_hold :
  assert property (xts.rd_valid && !xts.rd_ready |=> xts.rd_valid && $stable(
      {xts.rd_entry, xts.rd_keyid, xts.rd_data, xts.rd_tweaks}
  ));
  a_xwr_hold :
  assert property (xts.wr_valid && !xts.wr_ready |=> xts.wr_valid && $stable(
      {xts.wr_entry, xts.wr_keyid, xts.wr_data, xts.wr_tweaks}
  ));

  // Requests from the slave port hold too
  a_rd_req_hold :
  assert property (rd_req.valid && !rd_req.ready |=> rd_req.valid && $stable(rd_req.req));
  a_wr_req_hold :
  assert property (wr_req.valid && !wr_req.ready |=> wr_req.valid && $stable(wr_req.req));

  // The lines of one write burst arrive back to back
  a_wr_burst_order :
  assert property (wr_req.valid |-> wr_req.req.first == !bq_open);

  // Failed beats carry no data
  a_r_err_zero :
  assert property (rsp.r_valid && (rsp.r_resp != SME_RESP_OKAY) |-> rsp.r_data == '0);
  a_r_poison_err :
  assert property (rsp.r_valid && rsp.r_poison |-> rsp.r_resp == SME_RESP_SLVERR);

  // Responses come back only for work that is out
  a_dram_r_state :
  assert property (dram.r_valid |-> e_state[dram_r_entry] == SME_TST_DRAM);
  a_dram_ar_state :
  assert property (dram.ar_valid |-> e_state[dram_ar_entry] == SME_TST_DRAM);
  a_dram_b_slot :
  assert property (dram.b_valid |-> p_valid[dram_b_slot]);
  a_tw_rsp_pend :
  assert property (xts.tw_rsp_valid |-> e_tw_pend[tw_rsp_entry]);
  a_rd_rsp_state :
  assert property (xts.rd_rsp_valid |-> e_state[rd_rsp_entry] == SME_TST_DEC);
  a_wr_rsp_state :
  assert property (xts.wr_rsp_valid |-> e_state[wr_rsp_entry] == SME_TST_ENC);
  a_post_state :
  assert property (post_valid |-> e_state[post_idx] == SME_TST_OUTQ);

  // XTS lines go to DRAM whole
  a_xts_full_strobes :
  assert property (dram.w_valid && e_xts[post_idx] |-> dram.w_strb == '1);

  // Entries are free, in use, or held for their log record
  a_entry_count :
  assert property (32'(free_count) + 32'($countones(entry_valid)) + held_count == NUM_TRK);
  a_log_held_free :
  assert property ((log_rd_held & entry_valid) == '0);

  // A new request has at most one predecessor per chain
  a_link_rd_one :
  assert property (link_rd_valid |-> $onehot0(
      {link_rd_lpred, link_rd_ppred}
  ) && $onehot0(
      link_rd_ipred
  ));
  a_link_wr_one :
  assert property (link_wr_valid |-> $onehot0({link_wr_lpred, link_wr_ppred}));
  a_link_wr_no_id :
  assert property (link_wr_ipred == '0 && (!link_wr_valid || link_wr_head));
  a_link_idle :
  assert property (!link_rd_valid && !link_wr_valid |->
                   {link_rd_lpred, link_rd_ppred, link_wr_lpred, link_wr_ppred} == '0);

  // Queues never overflow
  a_lq_room :
  assert property (lq_push && !(lq_pop && lq_head_valid) |-> 32'(lq_count) < LQ_DEPTH);
  a_woq_room :
  assert property (woq_push && !(woq_pop && woq_head_valid) |-> 32'(woq_count) < WOQ_DEPTH);
  a_woq_resv :
  assert property (32'(woq_count) <= 32'(woq_resv) && 32'(woq_resv) <= WOQ_DEPTH);
  a_eir_room :
  assert property (eir_push |-> eir_in_ready);
  a_gq_room :
  assert property (gq_push |-> gq_in_ready);
  a_cirq_room :
  assert property (cirq_push |-> cirq_in_ready);
  a_girq_room :
  assert property (girq_push |-> girq_in_ready);

  a_gcm_iv_once :
  assert property (dram.w_valid && dram.w_ready && e_gcm[woq_head_idx] |-> !iv_repeat);
  a_gcm_iv_fresh :
  assert property (dram.w_valid && dram.w_ready && e_gcm[woq_head_idx] |-> chk_fresh_q[woq_head_idx]);

  // A held line has neither sent its DRAM read nor taken a counter. A read or a partial
  // write's read is held before its DRAM read (AR), any other write before its counter
  // (META). A partial write whose read is out sends a handed-back request again at once.
  a_held_waits :
  assert property ((hold_held & ~held_waiting) == '0);
  a_rmw_read_again :
  assert property ((g_again & rmw_read_out & ~g_again_go) == '0);

  // Key drain is never late
  a_busy_entries :
  assert property (keyctl.hold_valid && (|entry_busy) |-> keyctl.trk_busy);
  a_busy_accept :
  assert property (keyctl.hold_valid && ((rd_req.valid && rd_req.ready &&
      (rd_req.req.keyid == keyctl.hold_keyid)) || (wr_req.valid && wr_req.ready &&
      (wr_req.req.keyid == keyctl.hold_keyid))) |-> keyctl.trk_busy);

  // Partial writes read first only in XTS and GCM mode
  a_rmw_xts :
  assert property ((e_rmw & ~(e_xts | e_gcm) & entry_valid) == '0);

  // GCM lines go to DRAM whole, and only once their tag is in the MAC slot
  a_gcm_full_strobes :
  assert property (dram.w_valid && e_gcm[woq_head_idx] |-> dram.w_strb == '1);
  a_gcm_mac_first :
  assert property (dram.w_valid && e_gcm[woq_head_idx] |-> g_mac_done[woq_head_idx]);

  // Pads and tweaks never meet at the pad buffer, nor tag and decryption results at the
  // read return buffer
  a_pad_tweak_apart :
  assert property (!(pad_rsp_valid && xts.tw_rsp_valid));
  a_gcm_xts_results_apart :
  assert property (!(ghash_rd.rsp_valid && xts.rd_rsp_valid));

  // No GCM read leaves with OKAY unless its counter was zero or its counter, slot and
  // tag have all passed, as seen here on the metadata and hash ports
  a_gcm_rd_checked :
  assert property (rsp.r_valid && rsp.r_ready && (rsp.r_resp == SME_RESP_OKAY) && e_gcm[out_idx] |->
                   (chk_zero_q[out_idx] && (rsp.r_data == '0)) ||
                   (chk_tag_q[out_idx] && chk_slot_q[out_idx] && chk_ctr_ok_q[out_idx] &&
                    chk_mac_ok_q[out_idx]));


  // A failed line has at most one record waiting
  a_log_rd_once :
  assert property (log_rd_fail |-> !log_rd_wait[log_rd_fail_idx] && !log_rd_held[log_rd_fail_idx]);
  a_log_wr_once :
  assert property (log_wr_fail |-> !log_wr_wait[log_wr_fail_slot]);

  // Lines held back for the log
  c_log_held :
  cover property (log_rd_held != '0);

  // A dropped write is served within the bound, even under a stream of landing lines
  a_drop_bounded :
  assert property (32'(drop_wait_q) <= DROP_BOUND);
  c_drop_forced :
  cover property (drop_force);

  // The pad buffer address is chosen by the write side's grant, so a read side
  // read must hold that grant back
  a_ptb_read_side :
  assert property (ptb_rd_en_rd |-> !ptb_free_wr);

  // Flags that the read side keeps beside their counters. A dropped write turns
  // urgent after 16 cycles, as in sme_trk_rdp.
  a_drop_urgent_flag :
  assert property (drop_urgent == (drop_valid && (drop_urgent_wait == 5'd16)));
  a_room_flag :
  assert property (room_any == (room != '0));

endmodule

bind sme_trk sme_trk_chk #(
    .NUM_TRK(NUM_TRK),
    .NUM_PWT(NUM_PWT),
    .NUM_BQ(NUM_BQ),
    .LQ_DEPTH(LQ_DEPTH),
    .WOQ_DEPTH(WOQ_DEPTH),
    .MAC_WRITE_ACK(MAC_WRITE_ACK)
) u_trk_chk (
    .clk(clk),
    .rst_n(rst_n),
    .run(run),
    .rd_req(rd_req),
    .wr_req(wr_req),
    .rsp(rsp),
    .keyctl(keyctl),
    .xts(xts),
    .meta(meta),
    .ghash_rd(ghash_rd),
    .dram(dram),
    .e_state(e_state),
    .e_keyid(e_keyid),
    .e_xts(e_xts),
    .e_gcm(e_gcm),
    .e_line(e_line),
    .g_pend(g_pend),
    .g_mac_done(g_mac_done),
    .pad_rsp_valid(pad_rsp_valid),
    .out_idx(u_rdp.out_idx),
    .woq_head_idx(u_wrp.woq_head_idx),
    .e_rmw(e_rmw),
    .e_tw_pend(e_tw_pend),
    .req_tw(req_tw),
    .p_valid(p_valid),
    .free_count(free_count),
    .link_rd_valid(link_rd_valid),
    .link_rd_lpred(link_rd_lpred),
    .link_rd_ppred(link_rd_ppred),
    .link_rd_ipred(link_rd_ipred),
    .link_wr_valid(link_wr_valid),
    .link_wr_head(link_wr_head),
    .link_wr_lpred(link_wr_lpred),
    .link_wr_ppred(link_wr_ppred),
    .link_wr_ipred(link_wr_ipred),
    .post_valid(post_valid),
    .post_idx(post_idx),
    .lq_push(u_rdp.lq_push),
    .lq_pop(u_rdp.lq_pop),
    .lq_head_valid(u_rdp.lq_head_valid),
    .lq_count(u_rdp.lq_count),
    .woq_push(u_wrp.woq_push),
    .woq_pop(u_wrp.woq_pop),
    .woq_head_valid(u_wrp.woq_head_valid),
    .woq_count(u_wrp.woq_count),
    .woq_resv(u_wrp.woq_resv),
    .eir_push(u_wrp.eir_push),
    .eir_in_ready(u_wrp.eir_in_ready),
    .gq_push(u_wrp.gq_push),
    .gq_in_ready(u_wrp.u_gq.in_ready),
    .cirq_push(u_rdp.cirq_push),
    .cirq_in_ready(u_rdp.u_cirq.in_ready),
    .girq_push(u_rdp.girq_push),
    .girq_in_ready(u_rdp.u_girq.in_ready),
    .log_rd_wait(u_log.rd_wait_q),
    .log_rd_held(u_log.rd_held_q),
    .log_wr_wait(u_log.wr_wait_q),
    .log_rd_fail(log_rd_valid),
    .log_rd_fail_idx(log_rd_idx),
    .log_wr_fail(log_wr_valid),
    .log_wr_fail_slot(log_wr_slot),
    .bq_open(u_bq.open_q),
    .bq_open_new(u_bq.open_new),
    .bq_tail(u_bq.tail_q),
    .bq_head(u_bq.head_q),
    .bq_post_slot(u_bq.post_slot),
    .pwt_post_slot(u_pwt.slot_idx),
    .g_again(g_again),
    .g_again_go(g_again_go),
    .drop_valid(drop_valid),
    .drop_take(drop_take),
    .drop_force(u_rdp.drop_force),
    .release_valid(rekey.release_valid),
    .release_entry(rekey.release_entry),
    .hold_held(hold_held),
    .ptb_rd_en_rd(ptb_rd_en_rd),
    .ptb_free_wr(ptb_free_wr),
    .drop_urgent(u_rdp.drop_urgent),
    .drop_urgent_wait(u_rdp.drop_wait_q),
    .room_any(u_rdp.room_any_q),
    .room(u_rdp.room_q)
);
