// Tree walker. Demand walks (sme_walk_demand) verify and install missing chains, and one
// eviction walk per bank C write-back entry (sme_walk_evict) carries a dirty victim's
// version up to an on-chip ancestor. All of them share the mask lane, the metadata GHASH
// client and the DRAM port, each through an age-bounded grant, and a registered stage
// feeds GHASH from the queue of lane results.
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

  sme_geom_t geom;
  always_ff @(posedge clk) begin
    geom <= sme_geom_of(cfg.cfg);
  end

  // ---------------------------------------------------------------------------------
  // On-chip top

  logic         [SME_TOP_W-1:0] dw_top_idx;
  sme_version_t                 dw_top_version;
  logic         [SME_TOP_W-1:0] ev_top_idx;
  logic                         ev_top_bump;
  sme_version_t                 ev_top_version;

  localparam int unsigned EVICTS = SME_EVICT_WALKS;
  localparam int unsigned EV_W = SME_EVICT_W;
  localparam int unsigned GEN_W = 2;

  sme_walk_top u_top (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (walk.clear_top),
      .start_idx    (dw_top_idx),
      .start_version(dw_top_version),
      .evict_idx    (ev_top_idx),
      .evict_bump   (ev_top_bump),
      .evict_version(ev_top_version)
  );

  // ---------------------------------------------------------------------------------
  // Eviction walk outputs

  logic                                ev_evict_ready        [EVICTS];
  logic                                ev_bump_valid         [EVICTS];
  sme_level_t                          ev_bump_level         [EVICTS];
  sme_page_t                           ev_bump_page          [EVICTS];
  logic           [        EVICTS-1:0] ev_release;
  logic                                ev_join_valid         [EVICTS];
  sme_level_t                          ev_join_level         [EVICTS];
  logic           [               2:0] ev_join_slot          [EVICTS];
  logic           [     SME_CHAIN-1:0] ev_hold_open          [EVICTS];
  logic           [     SME_CHAIN-1:0] ev_hold_block         [EVICTS];
  logic           [         GEN_W-1:0] ev_gen                [EVICTS];
  logic                                ev_give_valid         [EVICTS];
  sme_level_t                          ev_give_level         [EVICTS];
  logic           [               2:0] ev_give_slot          [EVICTS];
  sme_version_t                        ev_give_version       [EVICTS];
  logic           [        EVICTS-1:0] ev_give_fail;
  sme_evict_idx_t                      ev_wait_holder        [EVICTS];
  sme_level_t                          ev_wait_level         [EVICTS];
  logic           [               2:0] ev_wait_slot          [EVICTS];
  logic           [         GEN_W-1:0] ev_wait_gen           [EVICTS];
  logic           [        EVICTS-1:0] ev_wait_version_valid;
  sme_version_t                        ev_wait_version       [EVICTS];
  logic           [        EVICTS-1:0] ev_wait_fail;
  logic           [        EVICTS-1:0] ev_wait_go;
  logic           [        EVICTS-1:0] ev_checked;
  sme_wb_idx_t                         ev_wb_rd_idx          [EVICTS];
  logic                                ev_hash_valid         [EVICTS];
  logic                                ev_tag_valid          [EVICTS];
  sme_wb_idx_t                         ev_tag_idx            [EVICTS];
  sme_tag_t                            ev_tag                [EVICTS];
  sme_wb_idx_t                         ev_stuck_idx          [EVICTS];
  logic           [        EVICTS-1:0] ev_busy;
  logic           [        EVICTS-1:0] ev_walk_top_bump;
  logic           [        EVICTS-1:0] ev_aes_req;
  sme_block_t                          ev_aes_j0_of          [EVICTS];
  logic           [SME_CHECK_ID_W-1:0] ev_aes_id_of          [EVICTS];
  sme_data_t                           ev_mq_data_of         [EVICTS];
  sme_line_t                           ev_mq_line_of         [EVICTS];
  logic           [        EVICTS-1:0] ev_log_want;
  sme_line_t                           ev_log_line_of        [EVICTS];
  logic           [        EVICTS-1:0] ev_ar_valid;
  sme_level_t                          ev_ar_level           [EVICTS];
  sme_line_t                           ev_ar_line            [EVICTS];
  logic           [        EVICTS-1:0] ev_w_valid;
  sme_level_t                          ev_w_level            [EVICTS];
  sme_line_t                           ev_w_line             [EVICTS];
  sme_data_t                           ev_w_data             [EVICTS];

  // ---------------------------------------------------------------------------------
  // Mask lane, granted by age among the eviction walks and the demand check stage

  logic                                dw_aes_valid;
  sme_block_t                          dw_aes_j0;
  logic           [          ID_W-1:0] dw_aes_id;
  logic                                aes_room;
  logic           [    FIFO_CNT_W-1:0] aes_inflight;
  logic           [    FIFO_CNT_W-1:0] mq_count;
  logic                                aes_grant;
  logic                                dw_grant;
  logic           [          EVICTS:0] lane_grant;
  sme_block_t                          lane_j0;
  logic           [          ID_W-1:0] lane_id;

  sme_grant #(
      .REQUESTERS(EVICTS + 1)
  ) u_lane_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid({dw_aes_valid, ev_aes_req}),
      .req_grant(lane_grant)
  );

  always_comb begin
    lane_j0 = dw_aes_j0;
    lane_id = dw_aes_id;
    for (int unsigned e = 0; e < EVICTS; e++) begin
      if (lane_grant[e]) begin
        lane_j0 = ev_aes_j0_of[e];
        lane_id = ev_aes_id_of[e] | (ID_W'(e) << 3);
      end
    end
  end

  assign aes_room = (aes_inflight + mq_count) < FIFO_CNT_W'(FIFO_DEPTH);
  assign aes.req_valid = aes_room && (lane_grant != '0);
  assign aes.req_keyid = '0;
  assign aes.req_internal = 1'b1;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign aes.req_data = lane_j0;
  assign aes.req_tag = lane_id;

  assign aes_grant = aes.req_valid && aes.req_ready;
  assign dw_grant = aes_grant && lane_grant[EVICTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_inflight <= '0;
    end else begin
      aes_inflight <= aes_inflight + FIFO_CNT_W'(aes_grant) - FIFO_CNT_W'(aes.rsp_valid);
    end
  end

  // ---------------------------------------------------------------------------------
  // Mask queue and GHASH stage

  logic                      mq_out_valid;
  logic [ID_W+SME_TAG_W-1:0] mq_out;
  logic                      mq_pop;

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

  logic       [      ID_W-1:0] mq_id;
  logic                        mq_evict;
  logic                        mq_newtag;
  logic       [SME_WALK_W-1:0] mq_walk;
  logic       [      EV_W-1:0] mq_ev;
  sme_level_t                  mq_level;
  sme_data_t                   dw_mq_data;
  sme_line_t                   dw_mq_line;

  assign mq_id = mq_out[SME_TAG_W+:ID_W];
  assign mq_evict = mq_id[7];
  assign mq_newtag = mq_id[6];
  assign mq_walk = mq_id[3+:SME_WALK_W];
  assign mq_ev = mq_id[3+:EV_W];
  assign mq_level = mq_id[2:0];

  // The victim entry read of the eviction walk at the queue head
  assign walk.wb_rd_idx = ev_wb_rd_idx[mq_ev];

  // The MSHR read of a demand check is registered here, so the 512-bit MSHR mux never
  // reaches the GHASH request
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
      gs_id   <= mq_id;
      gs_mask <= mq_out[SME_TAG_W-1:0];
      gs_line <= mq_evict ? ev_mq_line_of[mq_ev] : dw_mq_line;
      gs_data <= mq_evict ? ev_mq_data_of[mq_ev] : dw_mq_data;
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

  logic [ID_W-1:0] gr_id;
  logic            gr_evict;
  logic [EV_W-1:0] gr_ev;
  assign gr_id = ID_W'(ghash.rsp_entry);
  assign gr_evict = gr_id[7];
  assign gr_ev = gr_id[3+:EV_W];

  // ---------------------------------------------------------------------------------
  // Demand walks and the log

  logic           dw_log_valid;
  logic           dw_log_ready;
  sme_log_class_e dw_log_class;
  sme_line_t      dw_log_line;
  logic           ev_log_valid;
  logic           ev_log_ready;
  sme_line_t      ev_log_line;

  sme_walk_demand u_demand (
      .clk              (clk),
      .rst_n            (rst_n),
      .geom             (geom),
      .start_valid      (walk.start_valid),
      .start_walk       (walk.start_walk),
      .start_page       (walk.start_page),
      .start_levels     (walk.start_levels),
      .start_mshr       (walk.start_mshr),
      .start_anchor     (walk.start_anchor),
      .start_anchor_mshr(walk.start_anchor_mshr),
      .start_version    (walk.start_version),
      .mshr_arrived     (walk.mshr_arrived),
      .mshr_poison      (walk.mshr_poison),
      .mshr_read_error  (walk.mshr_read_error),
      .mshr_verified    (walk.mshr_verified),
      .mshr_failed      (walk.mshr_failed),
      .mshr_unused      (walk.mshr_unused),
      .mshr_held        (walk.mshr_held),
      .rd0_idx          (walk.rd0_idx),
      .rd0_data         (walk.rd0_data),
      .rd1_idx          (walk.rd1_idx),
      .rd1_data         (walk.rd1_data),
      .mshr_verify      (walk.mshr_verify),
      .mshr_fail        (walk.mshr_fail),
      .release_valid    (walk.release_valid),
      .release_mshr     (walk.release_mshr),
      .install_valid    (walk.install_valid),
      .install_ready    (walk.install_ready),
      .install_mshr     (walk.install_mshr),
      .install_ack      (walk.install_ack),
      .install_nack     (walk.install_nack),
      .walk_done        (walk.walk_done),
      .top_idx          (dw_top_idx),
      .top_version      (dw_top_version),
      .aes_valid        (dw_aes_valid),
      .aes_j0           (dw_aes_j0),
      .aes_id           (dw_aes_id),
      .aes_grant        (dw_grant),
      .mq_walk          (mq_walk),
      .mq_level         (mq_level),
      .mq_pop           (mq_pop && !mq_evict),
      .mq_data          (dw_mq_data),
      .mq_line          (dw_mq_line),
      .rsp_valid        (ghash.rsp_valid && !gr_evict),
      .rsp_walk         (gr_id[3+:SME_WALK_W]),
      .rsp_level        (gr_id[2:0]),
      .rsp_match        (ghash.rsp_match),
      .log_valid        (dw_log_valid),
      .log_ready        (dw_log_ready),
      .log_class        (dw_log_class),
      .log_line         (dw_log_line)
  );

  // ---------------------------------------------------------------------------------
  // Victims go to the lowest idle eviction walk

  logic [EVICTS-1:0] ev_idle;
  logic [  EV_W-1:0] ev_take;
  always_comb begin
    ev_take = '0;
    for (int e = EVICTS - 1; e >= 0; e--) begin
      ev_idle[e] = ev_evict_ready[e];
      if (ev_idle[e]) ev_take = EV_W'(e);
    end
  end
  assign walk.evict_ready = ev_idle != '0;

  // ---------------------------------------------------------------------------------
  // Parent bumps, one at a time through bank C. The answer names its walk.

  logic [EVICTS-1:0] bump_req;
  logic [EVICTS-1:0] bump_grant;
  always_comb begin
    for (int unsigned e = 0; e < EVICTS; e++) bump_req[e] = ev_bump_valid[e];
  end

  sme_grant #(
      .REQUESTERS(EVICTS)
  ) u_bump_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(bump_req),
      .req_grant(bump_grant)
  );

  always_comb begin
    walk.bump_walk  = '0;
    walk.bump_level = '0;
    walk.bump_page  = '0;
    for (int unsigned e = 0; e < EVICTS; e++) begin
      if (bump_grant[e]) begin
        walk.bump_walk  = EV_W'(e);
        walk.bump_level = ev_bump_level[e];
        walk.bump_page  = ev_bump_page[e];
      end
    end
  end
  assign walk.bump_valid = bump_req != '0;
  assign walk.evbuf_release = ev_release;

  assign ev_top_idx = SME_TOP_W'(walk.bump_rsp_page >> (3 * geom.levels));
  assign ev_top_bump = ev_walk_top_bump != '0;

  // Join of the answering walk into the holder's buffer
  logic             join_ok;
  logic             join_valid;
  sme_level_t       join_level;
  logic       [2:0] join_slot;
  always_comb begin
    join_valid = ev_join_valid[walk.bump_rsp_walk];
    join_level = ev_join_level[walk.bump_rsp_walk];
    join_slot  = ev_join_slot[walk.bump_rsp_walk];
  end
  assign join_ok = join_valid && walk.bump_rsp_holder != walk.bump_rsp_walk &&
      ev_hold_open[walk.bump_rsp_holder][join_level];

  // A joiner takes its version from its holder's mask and fails with it. A refused
  // walk goes on once its holder, in the generation it met, no longer blocks the level.
  always_comb begin
    for (int unsigned e = 0; e < EVICTS; e++) begin
      sme_evict_idx_t holder;
      holder = ev_wait_holder[e];
      ev_wait_version_valid[e] = ev_give_valid[holder] &&
          ev_give_level[holder] == ev_wait_level[e] && ev_give_slot[holder] == ev_wait_slot[e];
      ev_wait_version[e] = ev_give_version[holder];
      ev_wait_fail[e] = ev_give_fail[holder];
      ev_wait_go[e] = ev_gen[holder] != ev_wait_gen[e] || !ev_hold_block[holder][ev_wait_level[e]];
    end
  end

  // A waiting eviction walk tries again when a line may have changed its place or state.
  // The wake is registered, because the releases behind it come from the bump answer.
  // A clock late it can only repeat a bump, never miss one, since a walk also takes the
  // wake of the clock its bump was accepted.
  logic ev_wake_now;
  logic ev_wake;
  assign ev_wake_now = walk.wake || (ev_checked != '0) || (ev_release != '0) ||
      (walk.mshr_verify != '0) || (walk.mshr_fail != '0) || walk.install_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) ev_wake <= 1'b0;
    else ev_wake <= ev_wake_now;
  end

  // ---------------------------------------------------------------------------------
  // DRAM reads and writes, by age among the walks. The index carries walk and level.
  // A request the port has not taken keeps its grant, because the port needs it stable.

  logic [EVICTS-1:0] ar_age_grant;
  logic [EVICTS-1:0] w_age_grant;
  logic [EVICTS-1:0] ar_grant;
  logic [EVICTS-1:0] w_grant;
  logic              ar_hold;
  logic              w_hold;
  logic [EVICTS-1:0] ar_held;
  logic [EVICTS-1:0] w_held;

  assign ar_grant = ar_hold ? ar_held : ar_age_grant;
  assign w_grant  = w_hold ? w_held : w_age_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_hold <= 1'b0;
      w_hold  <= 1'b0;
    end else begin
      ar_hold <= dram.ar_valid && !dram.ar_ready;
      w_hold  <= dram.w_valid && !dram.w_ready;
    end
  end

  always_ff @(posedge clk) begin
    ar_held <= ar_grant;
    w_held  <= w_grant;
  end

  sme_grant #(
      .REQUESTERS(EVICTS)
  ) u_ar_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(ev_ar_valid),
      .req_grant(ar_age_grant)
  );

  sme_grant #(
      .REQUESTERS(EVICTS)
  ) u_w_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(ev_w_valid),
      .req_grant(w_age_grant)
  );

  always_comb begin
    dram.ar_idx  = '0;
    dram.ar_line = '0;
    dram.w_idx   = '0;
    dram.w_line  = '0;
    dram.w_data  = '0;
    for (int unsigned e = 0; e < EVICTS; e++) begin
      if (ar_grant[e]) begin
        dram.ar_idx  = SME_DRAM_IDX_W'({EV_W'(e), ev_ar_level[e]});
        dram.ar_line = ev_ar_line[e];
      end
      if (w_grant[e]) begin
        dram.w_idx  = SME_DRAM_IDX_W'({EV_W'(e), ev_w_level[e]});
        dram.w_line = ev_w_line[e];
        dram.w_data = ev_w_data[e];
      end
    end
  end
  assign dram.ar_valid = ev_ar_valid != '0;
  assign dram.w_valid  = ev_w_valid != '0;
  assign dram.w_strb   = '1;
  assign dram.w_poison = 1'b0;

  logic [EV_W-1:0] r_ev;
  logic [EV_W-1:0] b_ev;
  logic            r_bad;
  assign r_ev  = dram.r_idx[SME_LEVEL_W+:EV_W];
  assign b_ev  = dram.b_idx[SME_LEVEL_W+:EV_W];
  assign r_bad = dram.r_poison || (dram.r_resp != SME_RESP_OKAY);

  // ---------------------------------------------------------------------------------
  // Second failures to the log, lowest walk first

  logic [EVICTS-1:0] log_grant;
  always_comb begin
    log_grant   = '0;
    ev_log_line = '0;
    for (int e = EVICTS - 1; e >= 0; e--) begin
      if (ev_log_want[e]) begin
        log_grant = '0;
        log_grant[e] = ev_log_ready;
        ev_log_line = ev_log_line_of[e];
      end
    end
  end
  assign ev_log_valid = (log_grant & ev_log_want) != '0;

  // ---------------------------------------------------------------------------------
  // Victim entry updates. Tags and hashes follow the lane, so at most one of each
  // arrives per clock.

  always_comb begin
    walk.wb_hash_valid  = 1'b0;
    walk.wb_hash_idx    = '0;
    walk.wb_tag_valid   = 1'b0;
    walk.wb_tag_idx     = '0;
    walk.wb_tag         = '0;
    walk.wb_stuck_valid = 1'b0;
    walk.wb_stuck_idx   = '0;
    for (int unsigned e = 0; e < EVICTS; e++) begin
      if (ev_hash_valid[e]) begin
        walk.wb_hash_valid = 1'b1;
        walk.wb_hash_idx   = ev_wb_rd_idx[e];
      end
      if (ev_tag_valid[e]) begin
        walk.wb_tag_valid = 1'b1;
        walk.wb_tag_idx   = ev_tag_idx[e];
        walk.wb_tag       = ev_tag[e];
      end
      if (log_grant[e] && ev_log_want[e]) begin
        walk.wb_stuck_valid = 1'b1;
        walk.wb_stuck_idx   = ev_stuck_idx[e];
      end
    end
  end

  assign walk.busy = ev_busy != '0;

  // ---------------------------------------------------------------------------------
  // Eviction walks

  for (genvar e = 0; e < EVICTS; e++) begin : g_evict
    /* verilator lint_off PINCONNECTEMPTY */
    sme_walk_evict #(
        .GEN_W(GEN_W)
    ) u_evict (
        .clk               (clk),
        .rst_n             (rst_n),
        .geom              (geom),
        .run               (run.run),
        .evict_valid       (walk.evict_valid && ev_take == EV_W'(e)),
        .evict_ready       (ev_evict_ready[e]),
        .evict_wb          (walk.evict_wb),
        .evict_level       (walk.evict_level),
        .evict_page        (walk.evict_page),
        .bump_valid        (ev_bump_valid[e]),
        .bump_ready        (walk.bump_ready && bump_grant[e]),
        .bump_level        (ev_bump_level[e]),
        .bump_page         (ev_bump_page[e]),
        .bump_rsp_valid    (walk.bump_rsp_valid && walk.bump_rsp_walk == EV_W'(e)),
        .bump_rsp_status   (walk.bump_rsp_status),
        .bump_rsp_anchor   (walk.bump_rsp_anchor),
        .bump_rsp_version  (walk.bump_rsp_version),
        .evbuf_release     (ev_release[e]),
        .wake              (ev_wake),
        .join_valid        (ev_join_valid[e]),
        .join_level        (ev_join_level[e]),
        .join_slot         (ev_join_slot[e]),
        .join_ok           (join_ok),
        .join_holder       (walk.bump_rsp_holder),
        .join_gen          (ev_gen[walk.bump_rsp_holder]),
        .wait_holder       (ev_wait_holder[e]),
        .wait_level        (ev_wait_level[e]),
        .wait_slot         (ev_wait_slot[e]),
        .wait_gen          (ev_wait_gen[e]),
        .wait_version_valid(ev_wait_version_valid[e]),
        .wait_version      (ev_wait_version[e]),
        .wait_fail         (ev_wait_fail[e]),
        .wait_go           (ev_wait_go[e]),
        .hold_open         (ev_hold_open[e]),
        .hold_block        (ev_hold_block[e]),
        .hold_gen          (ev_gen[e]),
        .hold_valid        (join_ok && walk.bump_rsp_holder == EV_W'(e)),
        .hold_level        (join_level),
        .hold_slot         (join_slot),
        .give_valid        (ev_give_valid[e]),
        .give_level        (ev_give_level[e]),
        .give_slot         (ev_give_slot[e]),
        .give_version      (ev_give_version[e]),
        .give_fail         (ev_give_fail[e]),
        .checked           (ev_checked[e]),
        .wb_rd_idx         (ev_wb_rd_idx[e]),
        .wb_rd_data        (walk.wb_rd_data),
        .wb_hash_valid     (ev_hash_valid[e]),
        .wb_tag_valid      (ev_tag_valid[e]),
        .wb_tag_idx        (ev_tag_idx[e]),
        .wb_tag            (ev_tag[e]),
        .wb_stuck_idx      (ev_stuck_idx[e]),
        .wb_b_valid        (walk.wb_b_valid),
        .wb_b_idx          (walk.wb_b_idx),
        .busy              (ev_busy[e]),
        .ar_valid          (ev_ar_valid[e]),
        .ar_ready          (dram.ar_ready && ar_grant[e]),
        .ar_level          (ev_ar_level[e]),
        .ar_line           (ev_ar_line[e]),
        .w_valid           (ev_w_valid[e]),
        .w_ready           (dram.w_ready && w_grant[e]),
        .w_level           (ev_w_level[e]),
        .w_line            (ev_w_line[e]),
        .w_data            (ev_w_data[e]),
        .r_valid           (dram.r_valid && r_ev == EV_W'(e)),
        .r_level           (dram.r_idx[SME_LEVEL_W-1:0]),
        .r_data            (dram.r_data),
        .r_bad             (r_bad),
        .b_valid           (dram.b_valid && b_ev == EV_W'(e)),
        .b_level           (dram.b_idx[SME_LEVEL_W-1:0]),
        .top_bump          (ev_walk_top_bump[e]),
        .top_version       (ev_top_version),
        .aes_valid         (ev_aes_req[e]),
        .aes_j0            (ev_aes_j0_of[e]),
        .aes_id            (ev_aes_id_of[e]),
        .aes_grant         (aes_grant && lane_grant[e]),
        .mq_level          (mq_level),
        .mq_newtag         (mq_newtag),
        .mq_pop            (mq_pop && mq_evict && mq_ev == EV_W'(e)),
        .mq_data           (ev_mq_data_of[e]),
        .mq_line           (ev_mq_line_of[e]),
        .rsp_valid         (ghash.rsp_valid && gr_evict && gr_ev == EV_W'(e)),
        .rsp_level         (gr_id[2:0]),
        .rsp_newtag        (gr_id[6]),
        .rsp_match         (ghash.rsp_match),
        .rsp_tag           (ghash.rsp_tag),
        .log_valid         (ev_log_want[e]),
        .log_ready         (log_grant[e]),
        .log_line          (ev_log_line_of[e])
    );
    /* verilator lint_on PINCONNECTEMPTY */
  end

  sme_walk_log u_log (
      .clk           (clk),
      .rst_n         (rst_n),
      .walk_valid    (dw_log_valid),
      .walk_ready    (dw_log_ready),
      .walk_class    (dw_log_class),
      .walk_line     (dw_log_line),
      .mac_valid     (walk.log_valid),
      .mac_line      (walk.log_line),
      .mac_read_error(walk.log_read_error),
      .evict_valid   (ev_log_valid),
      .evict_ready   (ev_log_ready),
      .evict_line    (ev_log_line),
      .wrerr_valid   (walk.wrerr_valid),
      .wrerr_ready   (walk.wrerr_ready),
      .wrerr_line    (walk.wrerr_line),
      .log           (log)
  );

endmodule
