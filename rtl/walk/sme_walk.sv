// Tree walker. Each demand walk waits for every fetch of its chain, then checks all
// levels top down against the versions in their fresh parents (mask on the AES lane,
// GHASH and compare), and installs the chain top down once it has passed. The
// eviction walk bumps the victim's version at its first on-chip ancestor, fetches and
// checks the levels in between, writes them back under bumped versions and gives the
// victim its new tag. With ancestor buffers it finishes on the last B, and a second
// failure is logged as EVICT_FAIL.
module sme_walk
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_cfg_if.dst      cfg,
    sme_run_if.dst      run,
    sme_walk_if.walk    walk,
    sme_dram_if.client  dram,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_log_if.src      log
);

  localparam int unsigned FIFO_DEPTH = 32;
  localparam int unsigned FIFO_CNT_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned ID_W = SME_CHECK_ID_W;
  localparam int unsigned RETRY_CYCLES = 16;
  localparam int unsigned LOG_W = SME_LINE_W + 4;

  typedef enum logic [2:0] {
    DW_IDLE    = 3'd0,
    DW_FETCH   = 3'd1,
    DW_ISSUE   = 3'd2,
    DW_WAIT    = 3'd3,
    DW_DECIDE  = 3'd4,
    DW_INSTALL = 3'd5
  } dw_state_e;

  typedef enum logic [3:0] {
    EV_IDLE   = 4'd0,
    EV_BUMP   = 4'd1,
    EV_BUMPW  = 4'd2,
    EV_DELAY  = 4'd3,
    EV_FETCH  = 4'd4,
    EV_FETCHW = 4'd5,
    EV_CHECK  = 4'd6,
    EV_CHECKW = 4'd7,
    EV_TAG    = 4'd8,
    EV_TAGW   = 4'd9,
    EV_WRITE  = 4'd10,
    EV_BWAIT  = 4'd11
  } ev_state_e;

  sme_geom_t geom;
  always_ff @(posedge clk) begin
    geom <= sme_geom_of(cfg.cfg);
  end

  // J0 of a metadata tag: line address, version, six zero bits, then counter 1
  function automatic sme_block_t meta_j0(sme_line_t line, sme_version_t version);
    logic [SME_IV_W-1:0] iv;
    sme_block_t block;
    iv = {line, version, 6'd0};
    for (int unsigned b = 0; b < 12; b++) begin
      block[8*b+:8] = iv[SME_IV_W-1-8*b-:8];
    end
    block[127:96] = 32'h0100_0000;
    return block;
  endfunction

  // Reserved bits of a counter line (455 to 442) or a node (455 to 448)
  function automatic logic reserved_bad(logic [SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB] reserved,
                                        sme_level_t level);
    if (level == '0) return reserved != '0;
    return reserved[SME_META_TAG_LSB-1:SME_NODE_RSVD_LSB] != '0;
  endfunction

  // ---------------------------------------------------------------------------------
  // On-chip top

  sme_version_t                                  top         [SME_TOP_VERSIONS];

  // ---------------------------------------------------------------------------------
  // Demand walk state

  dw_state_e                                     dw_state    [       SME_WALKS];
  sme_page_t                                     dw_page     [       SME_WALKS];
  sme_level_t                                    dw_levels   [       SME_WALKS];
  logic          [SME_CHAIN-1:0][SME_MSHR_W-1:0] dw_mshr     [       SME_WALKS];
  sme_anchor_e                                   dw_anchor   [       SME_WALKS];
  sme_mshr_idx_t                                 dw_amshr    [       SME_WALKS];
  sme_version_t                                  dw_version  [       SME_WALKS];
  sme_level_t                                    dw_ptr      [       SME_WALKS];
  sme_level_t                                    dw_done     [       SME_WALKS];
  sme_level_t                                    dw_floor    [       SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_pass     [       SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_resbad   [       SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_poison   [       SME_WALKS];

  logic          [SME_MSHRS-1:0]                 dw_mshr_vec [       SME_WALKS];
  logic          [SME_WALKS-1:0]                 dw_fetched;
  logic          [SME_WALKS-1:0]                 dw_resolved;

  always_comb begin
    for (int unsigned w = 0; w < SME_WALKS; w++) begin
      dw_mshr_vec[w] = '0;
      dw_fetched[w]  = 1'b1;
      dw_poison[w]   = '0;
      for (int unsigned k = 0; k < SME_CHAIN; k++) begin
        if (sme_level_t'(k) < dw_levels[w]) begin
          dw_mshr_vec[w][dw_mshr[w][k]] = 1'b1;
          if (!walk.mshr_arrived[dw_mshr[w][k]]) dw_fetched[w] = 1'b0;
          dw_poison[w][k] = walk.mshr_poison[dw_mshr[w][k]];
        end
      end
      if (dw_anchor[w] == SME_ANCHOR_MSHR && !walk.mshr_arrived[dw_amshr[w]]) begin
        dw_fetched[w] = 1'b0;
      end
      dw_resolved[w] = (dw_anchor[w] != SME_ANCHOR_MSHR) || walk.mshr_verified[dw_amshr[w]] ||
          walk.mshr_failed[dw_amshr[w]];
    end
  end

  // Check issue: one level per clock, top down, from the lowest walk ready to issue
  logic                  is_valid;
  logic [SME_WALK_W-1:0] is_walk;
  always_comb begin
    is_valid = 1'b0;
    is_walk  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (dw_state[w] == DW_ISSUE) begin
        is_valid = 1'b1;
        is_walk  = SME_WALK_W'(w);
      end
    end
  end

  sme_level_t   is_level;
  logic         is_from_anchor;
  sme_version_t is_version;
  sme_line_t    is_line;
  assign is_level = dw_ptr[is_walk];
  assign is_from_anchor = (is_level == dw_levels[is_walk] - 1'b1);
  assign walk.rd1_idx = is_from_anchor ? dw_amshr[is_walk] : dw_mshr[is_walk][is_level+1'b1];
  assign is_line = sme_chain_line(geom, dw_page[is_walk], int'(is_level));
  always_comb begin
    if (is_from_anchor && dw_anchor[is_walk] != SME_ANCHOR_MSHR) begin
      is_version = dw_version[is_walk];
    end else begin
      is_version =
          sme_node_version(walk.rd1_data, sme_child_slot(dw_page[is_walk], int'(is_level)));
    end
  end

  // ---------------------------------------------------------------------------------
  // Eviction walk state

  ev_state_e                    ev_state;
  sme_wb_idx_t                  ev_wb;
  sme_level_t                   ev_level;
  sme_page_t                    ev_page;
  sme_level_t                   ev_anchor;
  sme_version_t                 ev_av;
  logic                         ev_attempt;
  sme_data_t                    ev_orig     [SME_CHAIN];
  sme_tag_t                     ev_tag      [SME_CHAIN];
  logic         [SME_CHAIN-1:0] ev_arrived;
  logic         [SME_CHAIN-1:0] ev_poison;
  logic         [SME_CHAIN-1:0] ev_pass;
  logic         [SME_CHAIN-1:0] ev_resbad;
  logic         [SME_CHAIN-1:0] ev_need;
  logic         [SME_CHAIN-1:0] ev_sent;
  logic         [SME_CHAIN-1:0] ev_done;
  logic         [SME_CHAIN-1:0] ev_written;
  logic         [SME_CHAIN-1:0] ev_bdone;
  logic                         ev_victim_b;
  sme_level_t                   ev_ptr;
  logic         [          4:0] ev_delay;

  // Buffers between the victim and its anchor
  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_need[j] = (sme_level_t'(j) > ev_level) && (sme_level_t'(j) < ev_anchor);
    end
  end

  function automatic sme_version_t ev_old(int unsigned j, sme_level_t anchor, sme_version_t av,
                                          sme_data_t parent, sme_page_t page);
    if (sme_level_t'(j) == anchor - 1'b1) return av - 1'b1;
    return sme_node_version(parent, sme_child_slot(page, j));
  endfunction

  sme_version_t ev_old_v[SME_CHAIN];
  sme_data_t    ev_bumped[SME_CHAIN];
  sme_version_t ev_victim_v;
  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_old_v[j] = ev_old(j, ev_anchor, ev_av, ev_orig[(j+1)%SME_CHAIN], ev_page);
      ev_bumped[j] = (j == 0) ? ev_orig[j] :
          sme_node_bump(ev_orig[j], sme_child_slot(ev_page, j - 1));
    end
    ev_victim_v = (ev_anchor == ev_level + 1'b1) ? ev_av :
        sme_node_version(ev_orig[ev_level+1'b1], sme_child_slot(ev_page, int'(ev_level))) + 1'b1;
  end

  // ---------------------------------------------------------------------------------
  // AES mask lane and the queue in front of GHASH

  logic                              ev_aes_valid;
  sme_line_t                         ev_aes_line;
  sme_version_t                      ev_aes_version;
  logic         [          ID_W-1:0] ev_aes_id;
  logic                              aes_room;
  logic         [    FIFO_CNT_W-1:0] aes_inflight;
  logic         [    FIFO_CNT_W-1:0] mq_count;
  logic                              mq_out_valid;
  logic         [ID_W+SME_TAG_W-1:0] mq_out;
  logic                              mq_pop;

  assign aes_room = (aes_inflight + mq_count) < FIFO_CNT_W'(FIFO_DEPTH);
  // Check stage. The MSHR read of the parent version is registered here, so the 512-bit
  // MSHR mux never reaches the lane request. MSHR data of a walk in ISSUE stays put
  // until its decision, and an anchor MSHR is held by its dependency count.
  logic                  cs_valid;
  logic                  cs_load;
  sme_block_t            cs_j0;
  logic       [ID_W-1:0] cs_tag;

  assign aes.req_valid = aes_room && (ev_aes_valid || cs_valid);
  assign aes.req_keyid = '0;
  assign aes.req_internal = 1'b1;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign aes.req_data = ev_aes_valid ? meta_j0(ev_aes_line, ev_aes_version) : cs_j0;
  assign aes.req_tag = ev_aes_valid ? ev_aes_id : cs_tag;

  logic aes_grant;
  logic dw_grant;
  logic ev_grant;
  assign aes_grant = aes.req_valid && aes.req_ready;
  assign dw_grant  = aes_grant && !ev_aes_valid;
  assign ev_grant  = aes_grant && ev_aes_valid;
  assign cs_load   = is_valid && (!cs_valid || dw_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cs_valid <= 1'b0;
    end else if (cs_load) begin
      cs_valid <= 1'b1;
    end else if (dw_grant) begin
      cs_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cs_load) begin
      cs_j0  <= meta_j0(is_line, is_version);
      cs_tag <= {2'b00, is_walk, is_level};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_inflight <= '0;
    end else begin
      aes_inflight <= aes_inflight + FIFO_CNT_W'(aes_grant) - FIFO_CNT_W'(aes.rsp_valid);
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  sme_fifo #(
      .WIDTH(ID_W + SME_TAG_W),
      .DEPTH(FIFO_DEPTH)
  ) u_mask_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aes.rsp_valid),
      .in_ready (),
      .in_data  ({aes.rsp_tag, aes.rsp_data[SME_TAG_W-1:0]}),
      .out_valid(mq_out_valid),
      .out_ready(mq_pop),
      .out_data (mq_out),
      .count    (mq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // GHASH issue
  logic       [      ID_W-1:0] gq_id;
  logic                        gq_evict;
  logic                        gq_newtag;
  logic       [SME_WALK_W-1:0] gq_walk;
  sme_level_t                  gq_level;
  sme_data_t                   gq_data;
  sme_line_t                   gq_line;
  sme_level_t                  gq_data_level;

  assign gq_id = mq_out[SME_TAG_W+:ID_W];
  assign gq_evict = gq_id[7];
  assign gq_newtag = gq_id[6];
  assign gq_walk = gq_id[3+:SME_WALK_W];
  assign gq_level = gq_id[2:0];
  assign walk.rd0_idx = dw_mshr[gq_walk][gq_level];
  assign walk.wb_rd_idx = ev_wb;

  always_comb begin
    if (!gq_evict) begin
      gq_data = walk.rd0_data;
      gq_line = sme_chain_line(geom, dw_page[gq_walk], int'(gq_level));
    end else if (!gq_newtag) begin
      gq_data = ev_orig[gq_level];
      gq_line = sme_chain_line(geom, ev_page, int'(gq_level));
    end else if (gq_level == ev_level) begin
      gq_data = walk.wb_rd_data;
      gq_line = sme_chain_line(geom, ev_page, int'(gq_level));
    end else begin
      gq_data = ev_bumped[gq_level];
      gq_line = sme_chain_line(geom, ev_page, int'(gq_level));
    end
    gq_data_level = gq_level;
  end

  // GHASH stage, registered for the same reason as the check stage
  logic                 gs_valid;
  logic      [ID_W-1:0] gs_id;
  sme_tag_t             gs_mask;
  sme_line_t            gs_line;
  sme_data_t            gs_data;
  logic                 gs_pop;

  assign gs_pop = gs_valid && ghash.req_ready;
  assign mq_pop = mq_out_valid && (!gs_valid || gs_pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gs_valid <= 1'b0;
    end else if (mq_pop) begin
      gs_valid <= 1'b1;
    end else if (gs_pop) begin
      gs_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (mq_pop) begin
      gs_id   <= gq_id;
      gs_mask <= mq_out[SME_TAG_W-1:0];
      gs_line <= gq_line;
      gs_data <= gq_data;
    end
  end

  assign ghash.req_valid = gs_valid;
  assign ghash.req_meta = 1'b1;
  assign ghash.req_keyid = '0;
  assign ghash.req_internal = 1'b1;
  assign ghash.req_line = gs_line;
  assign ghash.req_data = gs_data;
  assign ghash.req_mask = gs_mask;
  assign ghash.req_expect = gs_data[SME_META_TAG_LSB+:SME_TAG_W];
  assign ghash.req_entry = (ghash.ENTRY_W)'(gs_id);

  logic                        gr_valid;
  logic       [      ID_W-1:0] gr_id;
  logic                        gr_evict;
  logic                        gr_newtag;
  logic       [SME_WALK_W-1:0] gr_walk;
  sme_level_t                  gr_level;
  assign gr_valid = ghash.rsp_valid;
  assign gr_id = ID_W'(ghash.rsp_entry);
  assign gr_evict = gr_id[7];
  assign gr_newtag = gr_id[6];
  assign gr_walk = gr_id[3+:SME_WALK_W];
  assign gr_level = gr_id[2:0];

  // ---------------------------------------------------------------------------------
  // Demand walk decisions and installs, one walk per clock each

  logic                  dc_valid;
  logic [SME_WALK_W-1:0] dc_walk;
  logic                  in_valid;
  logic [SME_WALK_W-1:0] in_walk;
  logic                  in_busy;
  logic                  in_wait;
  logic [SME_WALK_W-1:0] in_cur;
  logic [           3:0] in_delay;

  always_comb begin
    dc_valid = 1'b0;
    dc_walk  = '0;
    in_valid = 1'b0;
    in_walk  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (dw_state[w] == DW_DECIDE) begin
        dc_valid = 1'b1;
        dc_walk  = SME_WALK_W'(w);
      end
      if (dw_state[w] == DW_INSTALL) begin
        in_valid = 1'b1;
        in_walk  = SME_WALK_W'(w);
      end
    end
  end

  // The highest failing level and everything below it fail. The levels above it passed
  // against a trusted parent, so they are verified and installed: another walk may be
  // anchored on one of them, and its page has no fault.
  logic                           dc_anchor_failed;
  logic                           dc_ok;
  logic                           dc_any_good;
  logic           [SME_CHAIN-1:0] dc_bad;
  logic           [SME_CHAIN-1:0] dc_good;
  sme_level_t                     dc_log_level;
  sme_level_t                     dc_floor;
  sme_log_class_e                 dc_log_class;
  logic           [SME_MSHRS-1:0] dc_good_vec;
  always_comb begin
    logic [SME_CHAIN-1:0] in_chain;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      in_chain[k] = sme_level_t'(k) < dw_levels[dc_walk];
    end
    dc_anchor_failed = (dw_anchor[dc_walk] == SME_ANCHOR_MSHR) && walk.mshr_failed[dw_amshr[dc_walk]];
    dc_bad = (dw_poison[dc_walk] | ~dw_pass[dc_walk] | dw_resbad[dc_walk]) & in_chain;
    dc_ok = !dc_anchor_failed && (dc_bad == '0);
    dc_log_level = '0;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      if (dc_bad[k]) dc_log_level = sme_level_t'(k);
    end
    dc_log_class = dw_poison[dc_walk][dc_log_level] ? SME_LOG_META_POISON :
        (dc_log_level == '0) ? SME_LOG_CTR_TAG : SME_LOG_NODE_TAG;

    dc_floor = dc_ok ? '0 : dc_log_level + 1'b1;
    dc_good = '0;
    dc_good_vec = '0;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      if (in_chain[k] && !dc_anchor_failed && sme_level_t'(k) >= dc_floor) begin
        dc_good[k] = 1'b1;
        dc_good_vec[dw_mshr[dc_walk][k]] = 1'b1;
      end
    end
    dc_any_good = dc_good != '0;
  end

  always_comb begin
    walk.mshr_verify = '0;
    walk.mshr_fail   = '0;
    if (dc_valid) begin
      walk.mshr_verify = dc_good_vec;
      walk.mshr_fail   = dw_mshr_vec[dc_walk] & ~dc_good_vec;
    end
  end
  assign walk.release_valid = dc_valid && dw_anchor[dc_walk] == SME_ANCHOR_MSHR;
  assign walk.release_mshr  = dw_amshr[dc_walk];

  logic dc_log;
  assign dc_log = dc_valid && !dc_ok && !dc_anchor_failed;

  assign walk.install_valid = in_busy && !in_wait && in_delay == '0;
  assign walk.install_mshr = dw_mshr[in_cur][dw_ptr[in_cur]];

  // ---------------------------------------------------------------------------------
  // Eviction walk requests and DRAM side

  assign walk.evict_ready = (ev_state == EV_IDLE) && run.run;
  assign walk.bump_valid = (ev_state == EV_BUMP);
  assign walk.bump_level = ev_level;
  assign walk.bump_page = ev_page;
  assign walk.busy = (ev_state != EV_IDLE);

  sme_level_t ev_next_fetch;
  logic       ev_fetch_left;
  sme_level_t ev_next_write;
  logic       ev_write_left;
  always_comb begin
    ev_fetch_left = 1'b0;
    ev_next_fetch = '0;
    ev_write_left = 1'b0;
    ev_next_write = '0;
    for (int j = SME_CHAIN - 1; j >= 0; j--) begin
      if (ev_need[j] && !ev_sent[j]) begin
        ev_fetch_left = 1'b1;
        ev_next_fetch = sme_level_t'(j);
      end
      if (ev_need[j] && !ev_written[j]) begin
        ev_write_left = 1'b1;
        ev_next_write = sme_level_t'(j);
      end
    end
  end

  assign dram.ar_valid = (ev_state == EV_FETCH) && ev_fetch_left;
  assign dram.ar_idx = SME_DRAM_IDX_W'(ev_next_fetch);
  assign dram.ar_line = sme_chain_line(geom, ev_page, int'(ev_next_fetch));
  assign dram.w_valid = (ev_state == EV_WRITE) && ev_write_left;
  assign dram.w_idx = SME_DRAM_IDX_W'(ev_next_write);
  assign dram.w_line = sme_chain_line(geom, ev_page, int'(ev_next_write));
  always_comb begin
    dram.w_data = ev_bumped[ev_next_write];
    dram.w_data[SME_META_TAG_LSB+:SME_TAG_W] = ev_tag[ev_next_write];
  end
  assign dram.w_strb   = '1;
  assign dram.w_poison = 1'b0;

  // Check and tag issue of the eviction walk, top down
  always_comb begin
    ev_aes_valid = 1'b0;
    ev_aes_line = sme_chain_line(geom, ev_page, int'(ev_ptr));
    ev_aes_version = ev_old_v[ev_ptr];
    ev_aes_id = {2'b10, 3'd0, ev_ptr};
    if (ev_state == EV_CHECK) begin
      ev_aes_valid = 1'b1;
    end else if (ev_state == EV_TAG) begin
      ev_aes_valid = 1'b1;
      ev_aes_id = {2'b11, 3'd0, ev_ptr};
      ev_aes_version = (ev_ptr == ev_level) ? ev_victim_v : ev_old_v[ev_ptr] + 1'b1;
    end
  end

  logic ev_checks_done;
  logic ev_tags_done;
  logic ev_all_b;
  assign ev_checks_done = ((ev_done & ev_need) == ev_need);
  assign ev_tags_done = ((ev_done & (ev_need | (SME_CHAIN'(1) << ev_level))) ==
                         (ev_need | (SME_CHAIN'(1) << ev_level)));
  assign ev_all_b = ((ev_bdone & ev_need) == ev_need) && ev_victim_b;

  logic ev_fail_now;
  assign ev_fail_now = (ev_state == EV_CHECKW) && ev_checks_done &&
      (((~ev_pass | ev_resbad | ev_poison) & ev_need) != '0);

  assign walk.wb_tag_valid = gr_valid && gr_evict && gr_newtag && gr_level == ev_level;
  assign walk.wb_tag_idx = ev_wb;
  assign walk.wb_tag = ghash.rsp_tag;
  assign walk.wb_stuck_valid = ev_fail_now && ev_attempt;
  assign walk.wb_stuck_idx = ev_wb;
  assign walk.evbuf_release = ((ev_state == EV_BWAIT) && ev_all_b) || walk.wb_stuck_valid;

  // ---------------------------------------------------------------------------------
  // Error log, one entry per clock

  logic             lq_walk_valid;
  logic [LOG_W-1:0] lq_walk_data;
  logic             lq_mac_valid;
  logic [LOG_W-1:0] lq_mac_data;
  logic             lq_ev_valid;
  logic [LOG_W-1:0] lq_ev_data;
  logic             lq_walk_pop;
  logic             lq_mac_pop;
  logic             lq_ev_pop;

  /* verilator lint_off PINCONNECTEMPTY */
  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(4)
  ) u_log_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dc_log),
      .in_ready (),
      .in_data  ({dc_log_class, sme_chain_line(geom, dw_page[dc_walk], int'(dc_log_level))}),
      .out_valid(lq_walk_valid),
      .out_ready(lq_walk_pop),
      .out_data (lq_walk_data),
      .count    ()
  );

  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(4)
  ) u_log_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk.log_valid),
      .in_ready (),
      .in_data  ({SME_LOG_META_POISON, walk.log_line}),
      .out_valid(lq_mac_valid),
      .out_ready(lq_mac_pop),
      .out_data (lq_mac_data),
      .count    ()
  );

  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(2)
  ) u_log_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk.wb_stuck_valid),
      .in_ready (),
      .in_data  ({SME_LOG_EVICT_FAIL, sme_chain_line(geom, ev_page, int'(ev_level))}),
      .out_valid(lq_ev_valid),
      .out_ready(lq_ev_pop),
      .out_data (lq_ev_data),
      .count    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  assign lq_ev_pop   = lq_ev_valid;
  assign lq_walk_pop = lq_walk_valid && !lq_ev_valid;
  assign lq_mac_pop  = lq_mac_valid && !lq_ev_valid && !lq_walk_valid;

  logic [LOG_W-1:0] log_data;
  assign log_data = lq_ev_valid ? lq_ev_data : lq_walk_valid ? lq_walk_data : lq_mac_data;
  assign log.valid = lq_ev_pop || lq_walk_pop || lq_mac_pop;
  assign log.log_class = sme_log_class_e'(log_data[SME_LINE_W+:4]);
  assign log.line = log_data[SME_LINE_W-1:0];
  assign log.keyid = '0;

  // ---------------------------------------------------------------------------------
  // State

  logic [SME_WALKS-1:0] done_pulse;
  assign walk.walk_done = done_pulse;

  logic [SME_TOP_W-1:0] start_top;
  logic [SME_TOP_W-1:0] ev_top;
  assign start_top = SME_TOP_W'(walk.start_page >> (3 * geom.levels));
  assign ev_top = SME_TOP_W'(ev_page >> (3 * geom.levels));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        dw_state[w]  <= DW_IDLE;
        dw_levels[w] <= '0;
        dw_anchor[w] <= SME_ANCHOR_TOP;
      end
      done_pulse <= '0;
      in_busy <= 1'b0;
      in_wait <= 1'b0;
      in_cur <= '0;
      in_delay <= '0;
      ev_state <= EV_IDLE;
      ev_attempt <= 1'b0;
      ev_level <= '0;
      ev_anchor <= '0;
      ev_arrived <= '0;
      ev_poison <= '0;
      ev_pass <= '0;
      ev_resbad <= '0;
      ev_sent <= '0;
      ev_done <= '0;
      ev_written <= '0;
      ev_bdone <= '0;
      ev_victim_b <= 1'b0;
      ev_ptr <= '0;
      ev_delay <= '0;
      for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
        top[t] <= '0;
      end
    end else begin
      done_pulse <= '0;

      if (walk.clear_top) begin
        for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
          top[t] <= '0;
        end
      end

      // Walk start
      if (walk.start_valid) begin
        dw_state[walk.start_walk] <= DW_FETCH;
        dw_page[walk.start_walk] <= walk.start_page;
        dw_levels[walk.start_walk] <= walk.start_levels;
        dw_mshr[walk.start_walk] <= walk.start_mshr;
        dw_anchor[walk.start_walk] <= walk.start_anchor;
        dw_amshr[walk.start_walk] <= walk.start_anchor_mshr;
        dw_version[walk.start_walk] <= (walk.start_anchor == SME_ANCHOR_TOP) ?
            top[start_top] : walk.start_version;
        dw_ptr[walk.start_walk] <= walk.start_levels - 1'b1;
        dw_done[walk.start_walk] <= '0;
        dw_pass[walk.start_walk] <= '0;
        dw_resbad[walk.start_walk] <= '0;
      end

      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        case (dw_state[w])
          DW_FETCH: begin
            if (dw_fetched[w]) dw_state[w] <= DW_ISSUE;
          end
          DW_WAIT: begin
            if (dw_done[w] == dw_levels[w] && dw_resolved[w]) dw_state[w] <= DW_DECIDE;
          end
          default: ;
        endcase
      end

      if (cs_load) begin
        if (dw_ptr[is_walk] == '0) dw_state[is_walk] <= DW_WAIT;
        else dw_ptr[is_walk] <= dw_ptr[is_walk] - 1'b1;
      end

      if (mq_pop && !gq_evict) begin
        dw_resbad[gq_walk][gq_level] <=
            reserved_bad(gq_data[SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB], gq_data_level);
      end
      if (gr_valid && !gr_evict) begin
        dw_pass[gr_walk][gr_level] <= ghash.rsp_match;
        dw_done[gr_walk] <= dw_done[gr_walk] + 1'b1;
      end

      if (dc_valid) begin
        if (dc_any_good) begin
          dw_state[dc_walk] <= DW_INSTALL;
          dw_ptr[dc_walk]   <= dw_levels[dc_walk] - 1'b1;
          dw_floor[dc_walk] <= dc_floor;
        end else begin
          dw_state[dc_walk]   <= DW_IDLE;
          done_pulse[dc_walk] <= 1'b1;
        end
      end

      // Installs, top down, one request at a time
      if (in_delay != '0) in_delay <= in_delay - 1'b1;
      if (!in_busy) begin
        if (in_valid) begin
          in_busy <= 1'b1;
          in_cur  <= in_walk;
        end
      end else if (walk.install_valid && walk.install_ready) begin
        in_wait <= 1'b1;
      end else if (in_wait && walk.install_ack) begin
        in_wait <= 1'b0;
        if (dw_ptr[in_cur] == dw_floor[in_cur]) begin
          in_busy <= 1'b0;
          dw_state[in_cur] <= DW_IDLE;
          done_pulse[in_cur] <= 1'b1;
        end else begin
          dw_ptr[in_cur] <= dw_ptr[in_cur] - 1'b1;
        end
      end else if (in_wait && walk.install_nack) begin
        in_wait  <= 1'b0;
        in_delay <= 4'd4;
      end

      // Eviction walk
      case (ev_state)
        EV_IDLE: begin
          if (walk.evict_valid && walk.evict_ready) begin
            ev_state <= EV_BUMP;
            ev_wb <= walk.evict_wb;
            ev_level <= walk.evict_level;
            ev_page <= walk.evict_page;
            ev_attempt <= 1'b0;
            ev_anchor <= walk.evict_level + 1'b1;
            ev_victim_b <= 1'b0;
          end
        end
        EV_BUMP: begin
          if (walk.bump_ready) ev_state <= EV_BUMPW;
        end
        EV_BUMPW: begin
          if (walk.bump_rsp_valid) begin
            if (walk.bump_rsp_status == SME_BUMP_WAIT) begin
              ev_state <= EV_DELAY;
              ev_delay <= 5'(RETRY_CYCLES);
            end else begin
              ev_anchor <= walk.bump_rsp_anchor;
              if (walk.bump_rsp_status == SME_BUMP_TOP) begin
                ev_av <= top[ev_top] + 1'b1;
                top[ev_top] <= top[ev_top] + 1'b1;
              end else begin
                ev_av <= walk.bump_rsp_version;
              end
              ev_sent <= '0;
              ev_arrived <= '0;
              ev_poison <= '0;
              ev_done <= '0;
              ev_pass <= '0;
              ev_resbad <= '0;
              ev_written <= '0;
              ev_bdone <= '0;
              ev_state <= EV_FETCH;
            end
          end
        end
        EV_DELAY: begin
          ev_delay <= ev_delay - 1'b1;
          if (ev_delay == 5'd1) ev_state <= EV_BUMP;
        end
        EV_FETCH: begin
          if (!ev_fetch_left) begin
            ev_state <= EV_FETCHW;
          end else if (dram.ar_ready) begin
            ev_sent[ev_next_fetch] <= 1'b1;
          end
        end
        EV_FETCHW: begin
          if ((ev_arrived & ev_need) == ev_need) begin
            ev_done  <= '0;
            ev_ptr   <= ev_anchor - 1'b1;
            ev_state <= (ev_need == '0) ? EV_TAG : EV_CHECK;
            if (ev_need == '0) ev_ptr <= ev_level;
          end
        end
        EV_CHECK: begin
          if (ev_grant) begin
            if (ev_ptr == ev_level + 1'b1) ev_state <= EV_CHECKW;
            else ev_ptr <= ev_ptr - 1'b1;
          end
        end
        EV_CHECKW: begin
          if (ev_checks_done) begin
            ev_done <= '0;
            if (ev_fail_now) begin
              if (!ev_attempt) begin
                ev_attempt <= 1'b1;
                ev_sent <= '0;
                ev_arrived <= '0;
                ev_poison <= '0;
                ev_pass <= '0;
                ev_resbad <= '0;
                ev_state <= EV_FETCH;
              end else begin
                ev_state <= EV_IDLE;
              end
            end else begin
              ev_ptr   <= ev_anchor - 1'b1;
              ev_state <= EV_TAG;
            end
          end
        end
        EV_TAG: begin
          if (ev_grant) begin
            if (ev_ptr == ev_level) ev_state <= EV_TAGW;
            else ev_ptr <= ev_ptr - 1'b1;
          end
        end
        EV_TAGW: begin
          // Without ancestor buffers the write-back entry holds the victim until its B
          if (ev_tags_done) ev_state <= (ev_need == '0) ? EV_IDLE : EV_WRITE;
        end
        EV_WRITE: begin
          if (!ev_write_left) begin
            ev_state <= EV_BWAIT;
          end else if (dram.w_ready) begin
            ev_written[ev_next_write] <= 1'b1;
          end
        end
        EV_BWAIT: begin
          if (ev_all_b) ev_state <= EV_IDLE;
        end
        default: ev_state <= EV_IDLE;
      endcase

      if (dram.r_valid) begin
        ev_arrived[dram.r_idx[SME_LEVEL_W-1:0]] <= 1'b1;
        ev_poison[dram.r_idx[SME_LEVEL_W-1:0]]  <= dram.r_poison || (dram.r_resp != SME_RESP_OKAY);
      end
      if (dram.b_valid) ev_bdone[dram.b_idx[SME_LEVEL_W-1:0]] <= 1'b1;
      if (walk.wb_b_valid && walk.wb_b_idx == ev_wb && ev_state != EV_IDLE) ev_victim_b <= 1'b1;
      if (mq_pop && gq_evict && !gq_newtag)
        ev_resbad[gq_level] <= reserved_bad(
            gq_data[SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB], gq_data_level
        );
      if (gr_valid && gr_evict) begin
        ev_done[gr_level] <= 1'b1;
        if (!gr_newtag) ev_pass[gr_level] <= ghash.rsp_match;
        else ev_tag[gr_level] <= ghash.rsp_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dram.r_valid) ev_orig[dram.r_idx[SME_LEVEL_W-1:0]] <= dram.r_data;
  end

endmodule
