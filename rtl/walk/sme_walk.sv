// Tree walker. Demand walks (sme_walk_demand) verify and install missing chains, and the
// eviction walk (sme_walk_evict) carries dirty victims' versions up to an on-chip
// ancestor. Both share the mask lane and the metadata GHASH client: lane results wait
// in a queue sized for every request in flight, and a registered stage feeds GHASH.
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
  // Mask lane, the eviction walk first

  logic                        dw_aes_valid;
  sme_block_t                  dw_aes_j0;
  logic       [      ID_W-1:0] dw_aes_id;
  logic                        ev_aes_valid;
  sme_block_t                  ev_aes_j0;
  logic       [      ID_W-1:0] ev_aes_id;
  logic                        aes_room;
  logic       [FIFO_CNT_W-1:0] aes_inflight;
  logic       [FIFO_CNT_W-1:0] mq_count;
  logic                        aes_grant;
  logic                        dw_grant;
  logic                        ev_grant;

  assign aes_room = (aes_inflight + mq_count) < FIFO_CNT_W'(FIFO_DEPTH);
  assign aes.req_valid = aes_room && (ev_aes_valid || dw_aes_valid);
  assign aes.req_keyid = '0;
  assign aes.req_internal = 1'b1;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign aes.req_data = ev_aes_valid ? ev_aes_j0 : dw_aes_j0;
  assign aes.req_tag = ev_aes_valid ? ev_aes_id : dw_aes_id;

  assign aes_grant = aes.req_valid && aes.req_ready;
  assign dw_grant = aes_grant && !ev_aes_valid;
  assign ev_grant = aes_grant && ev_aes_valid;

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
  sme_level_t                  mq_level;
  sme_data_t                   dw_mq_data;
  sme_line_t                   dw_mq_line;
  sme_data_t                   ev_mq_data;
  sme_line_t                   ev_mq_line;

  assign mq_id = mq_out[SME_TAG_W+:ID_W];
  assign mq_evict = mq_id[7];
  assign mq_newtag = mq_id[6];
  assign mq_walk = mq_id[3+:SME_WALK_W];
  assign mq_level = mq_id[2:0];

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
      gs_line <= mq_evict ? ev_mq_line : dw_mq_line;
      gs_data <= mq_evict ? ev_mq_data : dw_mq_data;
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
  assign gr_id = ID_W'(ghash.rsp_entry);
  assign gr_evict = gr_id[7];

  // ---------------------------------------------------------------------------------
  // Walks and the log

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
      .mshr_verified    (walk.mshr_verified),
      .mshr_failed      (walk.mshr_failed),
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

  sme_walk_evict u_evict (
      .clk             (clk),
      .rst_n           (rst_n),
      .geom            (geom),
      .run             (run.run),
      .evict_valid     (walk.evict_valid),
      .evict_ready     (walk.evict_ready),
      .evict_wb        (walk.evict_wb),
      .evict_level     (walk.evict_level),
      .evict_page      (walk.evict_page),
      .bump_valid      (walk.bump_valid),
      .bump_ready      (walk.bump_ready),
      .bump_level      (walk.bump_level),
      .bump_page       (walk.bump_page),
      .bump_rsp_valid  (walk.bump_rsp_valid),
      .bump_rsp_status (walk.bump_rsp_status),
      .bump_rsp_anchor (walk.bump_rsp_anchor),
      .bump_rsp_version(walk.bump_rsp_version),
      .evbuf_release   (walk.evbuf_release),
      .wb_rd_idx       (walk.wb_rd_idx),
      .wb_rd_data      (walk.wb_rd_data),
      .wb_tag_valid    (walk.wb_tag_valid),
      .wb_tag_idx      (walk.wb_tag_idx),
      .wb_tag          (walk.wb_tag),
      .wb_stuck_valid  (walk.wb_stuck_valid),
      .wb_stuck_idx    (walk.wb_stuck_idx),
      .wb_b_valid      (walk.wb_b_valid),
      .wb_b_idx        (walk.wb_b_idx),
      .busy            (walk.busy),
      .dram            (dram),
      .top_idx         (ev_top_idx),
      .top_bump        (ev_top_bump),
      .top_version     (ev_top_version),
      .aes_valid       (ev_aes_valid),
      .aes_j0          (ev_aes_j0),
      .aes_id          (ev_aes_id),
      .aes_grant       (ev_grant),
      .mq_level        (mq_level),
      .mq_newtag       (mq_newtag),
      .mq_pop          (mq_pop && mq_evict),
      .mq_data         (ev_mq_data),
      .mq_line         (ev_mq_line),
      .rsp_valid       (ghash.rsp_valid && gr_evict),
      .rsp_level       (gr_id[2:0]),
      .rsp_newtag      (gr_id[6]),
      .rsp_match       (ghash.rsp_match),
      .rsp_tag         (ghash.rsp_tag),
      .log_valid       (ev_log_valid),
      .log_ready       (ev_log_ready),
      .log_line        (ev_log_line)
  );

  sme_walk_log u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .walk_valid (dw_log_valid),
      .walk_ready (dw_log_ready),
      .walk_class (dw_log_class),
      .walk_line  (dw_log_line),
      .mac_valid  (walk.log_valid),
      .mac_line   (walk.log_line),
      .evict_valid(ev_log_valid),
      .evict_ready(ev_log_ready),
      .evict_line (ev_log_line),
      .wrerr_valid(walk.wrerr_valid),
      .wrerr_ready(walk.wrerr_ready),
      .wrerr_line (walk.wrerr_line),
      .log        (log)
  );

endmodule
