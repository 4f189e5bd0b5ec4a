// Write side of the tracker, with the write data buffer, XTS encryption and GCM pad
// XOR with their merge for partial lines, and the DRAM write queue. A line is picked
// only when the queue has a place reserved for it, because the cipher result cannot
// wait. A GCM line enters the queue when its hash is granted, and its DRAM write waits
// until its tag is in the MAC slot. The queue hands each line to DRAM together with a
// posted-write slot.
module sme_trk_wrp
  import sme_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_PWT = 128,
    parameter int unsigned WOQ_DEPTH = 32,
    localparam int unsigned IDX_W = $clog2(NUM_TRK),
    localparam int unsigned PWT_W = $clog2(NUM_PWT)
) (
    input logic clk,
    input logic rst_n,

    // W data of accepted lines
    input logic                  wdb_wr_en,
    input logic      [IDX_W-1:0] wdb_wr_addr,
    input sme_data_t             wdb_wr_data,
    input sme_strb_t             wdb_wr_strb,

    // Entry state
    input  sme_keyid_t [NUM_TRK-1:0] e_keyid,
    input  sme_line_t  [NUM_TRK-1:0] e_line,
    input  logic       [NUM_TRK-1:0] e_poison,
    input  logic       [NUM_TRK-1:0] req_wsel_byp,
    input  logic       [NUM_TRK-1:0] req_wsel_xts,
    input  logic       [NUM_TRK-1:0] req_wsel_rmw,
    input  logic       [NUM_TRK-1:0] req_wsel_fwd,
    input  logic       [NUM_TRK-1:0] req_wsel_gcm,
    input  logic       [NUM_TRK-1:0] e_gcm,
    input  logic       [NUM_TRK-1:0] g_mac_done,
    output logic       [NUM_TRK-1:0] pick_wsel,

    // Tweaks as they arrive
    input logic                  tw_rsp_valid,
    input logic      [IDX_W-1:0] tw_rsp_idx,
    input sme_data_t             tw_rsp_tweaks,

    // Buffers shared with the read side
    input  logic                      ptb_free_wr,
    output logic                      ptb_rd_en,
    output logic      [    IDX_W-1:0] ptb_rd_addr,
    input  sme_data_t                 ptb_rd_data,
    input  logic                      rrb_free_wr,
    output logic                      rrb_rd_en,
    output logic      [    IDX_W-1:0] rrb_rd_addr,
    input  sme_data_t                 rrb_rd_data,
    output logic                      rmw_block,
    input  logic      [SME_TAG_W-1:0] mask_rd_data,

    // GCM hash of written lines, and their tags for the MAC slot
           sme_ghash_if.client                 ghash,
    output logic                               wtag_valid,
    output logic               [    IDX_W-1:0] wtag_idx,
    output logic               [SME_TAG_W-1:0] wtag,

    // XTS encryption
    output logic         xts_wr_valid,
    input  logic         xts_wr_ready,
    output sme_trk_idx_t xts_wr_entry,
    output sme_keyid_t   xts_wr_keyid,
    output sme_data_t    xts_wr_data,
    output sme_data_t    xts_wr_tweaks,
    input  logic         xts_wr_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Index bits above the entry count are always zero
    input  sme_trk_idx_t xts_wr_rsp_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  sme_data_t    xts_wr_rsp_data,

    // DRAM write
    output logic          dram_w_valid,
    input  logic          dram_w_ready,
    output sme_dram_idx_t dram_w_idx,
    output sme_line_t     dram_w_line,
    output sme_data_t     dram_w_data,
    output sme_strb_t     dram_w_strb,
    output logic          dram_w_poison,

    // Posted-write slot and the post
    input  logic             slot_avail,
    input  logic [PWT_W-1:0] slot_idx,
    output logic             post_valid,
    output logic [IDX_W-1:0] post_idx
);

  localparam int unsigned EIR_W = IDX_W + SME_KEYID_W + 2 * SME_DATA_W;
  localparam int unsigned WOQ_W = IDX_W + SME_STRB_W + SME_DATA_W;
  localparam int unsigned WOQ_CNT_W = $clog2(WOQ_DEPTH + 1);
  localparam int unsigned EIR_DEPTH = 3;
  localparam int unsigned EIR_CNT_W = $clog2(EIR_DEPTH + 1);
  localparam int unsigned GQ_W = IDX_W + SME_DATA_W + SME_TAG_W;
  localparam int unsigned GQ_DEPTH = 3;
  localparam int unsigned GQ_CNT_W = $clog2(GQ_DEPTH + 1);
  localparam int unsigned GH_ENTRY_W = ghash.ENTRY_W;

  typedef enum logic [1:0] {
    WSEL_BYP = 2'd0,
    WSEL_XTS = 2'd1,
    WSEL_RMW = 2'd2
  } wsel_kind_e;

  logic                                   take;
  logic                                   xts_ok;
  logic                                   rmw_ok;
  logic       [              NUM_TRK-1:0] line_now_free;
  logic                                   line_take;
  logic                                   line_valid;
  logic       [              NUM_TRK-1:0] line_onehot;
  logic       [                IDX_W-1:0] line_idx;
  logic                                   line_xts;
  logic                                   rmw_take;
  logic                                   rmw_valid;
  logic       [              NUM_TRK-1:0] rmw_onehot;
  logic       [                IDX_W-1:0] rmw_idx;
  logic                                   rmw_any;
  logic                                   pick_valid;
  logic                                   fwd_valid;
  logic                                   line_any;
  sme_data_t                              fwd_tweaks;
  logic                                   x1_fwd;
  logic       [                IDX_W-1:0] pick_idx;
  wsel_kind_e                             pick_kind;

  // Read stage, one cycle after the pick
  logic                                   x1_valid;
  logic       [                IDX_W-1:0] x1_idx;
  wsel_kind_e                             x1_kind;
  logic                                   x1_gcm;
  sme_data_t                              x1_plain;

  // GCM hash input queue
  logic                                   gq_push;
  logic                                   gq_out_valid;
  logic                                   gq_pop;
  logic       [                 GQ_W-1:0] gq_out;
  logic       [             GQ_CNT_W-1:0] gq_count;
  logic                                   gq_ok;
  logic                                   gcm_ok;
  logic       [                IDX_W-1:0] gq_idx;

  logic                                   x1_byp_hold;
  logic       [SME_STRB_W+SME_DATA_W-1:0] wdb_rd_data;
  sme_strb_t                              wdb_strb;
  sme_data_t                              wdb_data;
  sme_data_t                              merged;

  // Encryption input queue
  logic                                   eir_push;
  logic                                   eir_in_ready;
  logic                                   eir_out_valid;
  logic       [                EIR_W-1:0] eir_out;
  logic       [            EIR_CNT_W-1:0] eir_count;
  logic                                   eir_ok;

  // DRAM write queue
  logic                                   woq_push;
  logic       [                WOQ_W-1:0] woq_push_data;
  logic                                   woq_pop;
  logic                                   woq_head_valid;
  logic       [                WOQ_W-1:0] woq_head;
  logic       [            WOQ_CNT_W-1:0] woq_count;
  logic       [            WOQ_CNT_W-1:0] woq_resv;
  logic       [                IDX_W-1:0] woq_head_idx;

  // Write data buffer
  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_STRB_W + SME_DATA_W)
  ) u_wdb (
      .clk    (clk),
      .wr_en  (wdb_wr_en),
      .wr_addr(wdb_wr_addr),
      .wr_data({wdb_wr_strb, wdb_wr_data}),
      .rd_en  (pick_valid),
      .rd_addr(pick_idx),
      .rd_data(wdb_rd_data)
  );

  assign wdb_strb = wdb_rd_data[SME_DATA_W+:SME_STRB_W];
  assign wdb_data = wdb_rd_data[SME_DATA_W-1:0];

  // Full lines and partial lines are picked separately, because only a partial line
  // needs the read return buffer and its picker must say so before the pick
  // Room checks leave out this cycle's pop, because the AES and GHASH grants are
  // combinational in their own units and too late for the pick and the pad buffer
  // address. Each queue has one place more than a line per clock needs instead.
  assign eir_ok = ({1'b0, eir_count} + (EIR_CNT_W + 1)'(x1_valid && (x1_kind != WSEL_BYP))) <
      (EIR_CNT_W + 1)'(EIR_DEPTH);
  assign gq_ok = ({1'b0, gq_count} + (GQ_CNT_W + 1)'(x1_valid && (x1_kind != WSEL_BYP) && x1_gcm)) <
      (GQ_CNT_W + 1)'(GQ_DEPTH);
  assign xts_ok = eir_ok && ptb_free_wr;
  assign gcm_ok = gq_ok && ptb_free_wr;
  assign rmw_ok = xts_ok && gcm_ok && rrb_free_wr;
  assign take = (woq_resv != WOQ_CNT_W'(WOQ_DEPTH)) && !x1_byp_hold;

  assign rmw_take = take && rmw_ok;
  assign rmw_block = rmw_any && rmw_take;
  assign line_take = take && !rmw_block && !fwd_valid;

  // The pad buffer grant comes late from the read side, so the line pick is worked out
  // for both outcomes and the grant only selects at its end. Without the grant only
  // bypass lines can go.
  assign line_now_free = req_wsel_byp | (req_wsel_xts & {NUM_TRK{eir_ok}}) |
      (req_wsel_gcm & {NUM_TRK{gq_ok}});

  sme_trk_pick_dual #(
      .N(NUM_TRK)
  ) u_line_pick (
      .clk         (clk),
      .rst_n       (rst_n),
      .req         (req_wsel_byp | req_wsel_xts | req_wsel_gcm),
      .req_now_high(line_now_free),
      .req_now_low (req_wsel_byp),
      .select_high (ptb_free_wr),
      .attr        (req_wsel_xts | req_wsel_gcm),
      .take        (line_take),
      .pick_valid  (line_valid),
      .pick_onehot (line_onehot),
      .pick_idx    (line_idx),
      .pick_attr   (line_xts),
      .any_q       (line_any)
  );

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_rmw_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_wsel_rmw),
      .req_now    (req_wsel_rmw),
      .attr       ('0),
      .take       (rmw_take),
      .pick_valid (rmw_valid),
      .pick_onehot(rmw_onehot),
      .pick_idx   (rmw_idx),
      // No attribute needed
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .any_q      (rmw_any)
  );

  // A full XTS line whose tweaks arrive now is encrypted with them straight away, so
  // that writes need the pad buffer's read port, which reads keep busy, only rarely.
  // Lines that missed this wait in the picker, which goes first whenever it can.
  assign fwd_valid = tw_rsp_valid && req_wsel_fwd[tw_rsp_idx] && take && eir_ok && !rmw_block &&
      !(line_any && xts_ok);

  always_ff @(posedge clk) begin
    if (tw_rsp_valid) begin
      fwd_tweaks <= tw_rsp_tweaks;
    end
  end

  assign pick_valid = line_valid || rmw_valid || fwd_valid;
  assign pick_idx   = fwd_valid ? tw_rsp_idx : (line_idx | rmw_idx);
  assign pick_kind  = rmw_valid ? WSEL_RMW : ((line_xts || fwd_valid) ? WSEL_XTS : WSEL_BYP);

  always_comb begin
    pick_wsel = line_onehot | rmw_onehot;
    if (fwd_valid) begin
      pick_wsel[tw_rsp_idx] = 1'b1;
    end
  end

  // A bypass line may read the pad buffer for nothing while nobody else needs it
  assign ptb_rd_en   = pick_valid && ptb_free_wr;
  assign ptb_rd_addr = pick_idx;
  assign rrb_rd_en   = rmw_valid;
  assign rrb_rd_addr = rmw_idx;

  // Read stage. A bypass line gives the queue to a hash request even before it is
  // granted, because the grant is too late to stop the next pick.
  assign x1_byp_hold = x1_valid && (x1_kind == WSEL_BYP) && (xts_wr_rsp_valid || ghash.req_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x1_valid <= 1'b0;
    end else begin
      x1_valid <= pick_valid || x1_byp_hold;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_valid) begin
      x1_idx  <= pick_idx;
      x1_kind <= pick_kind;
      x1_fwd  <= fwd_valid;
      x1_gcm  <= e_gcm[pick_idx];
    end
  end

  always_comb begin
    for (int b = 0; b < SME_STRB_W; b++) begin
      merged[b*8+:8] = wdb_strb[b] ? wdb_data[b*8+:8] : rrb_rd_data[b*8+:8];
    end
  end

  assign x1_plain = (x1_kind == WSEL_RMW) ? merged : wdb_data;

  // Encryption input
  assign eir_push = x1_valid && (x1_kind != WSEL_BYP) && !x1_gcm;

  sme_fifo #(
      .WIDTH(EIR_W),
      .DEPTH(EIR_DEPTH)
  ) u_eir (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(eir_push),
      .in_ready(eir_in_ready),
      .in_data({x1_idx, e_keyid[x1_idx], x1_plain, x1_fwd ? fwd_tweaks : ptb_rd_data}),
      .out_valid(eir_out_valid),
      .out_ready(xts_wr_ready),
      .out_data(eir_out),
      .count(eir_count)
  );

  assign xts_wr_valid = eir_out_valid;
  assign xts_wr_entry = SME_TRK_IDX_W'(eir_out[EIR_W-1-:IDX_W]);
  assign xts_wr_keyid = eir_out[2*SME_DATA_W+:SME_KEYID_W];
  assign xts_wr_data = eir_out[SME_DATA_W+:SME_DATA_W];
  assign xts_wr_tweaks = eir_out[SME_DATA_W-1:0];

  // GCM ciphertext and its hash. The line goes to the DRAM write queue when its hash is
  // granted, and never in a cycle that an XTS result takes the queue.
  assign gq_push = x1_valid && (x1_kind != WSEL_BYP) && x1_gcm;

  sme_fifo #(
      .WIDTH(GQ_W),
      .DEPTH(GQ_DEPTH)
  ) u_gq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (gq_push),
      // Picks are gated by the queue's room
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  ({x1_idx, x1_plain ^ ptb_rd_data, mask_rd_data}),
      .out_valid(gq_out_valid),
      .out_ready(gq_pop),
      .out_data (gq_out),
      .count    (gq_count)
  );

  assign gq_idx = gq_out[GQ_W-1-:IDX_W];
  assign ghash.req_valid = gq_out_valid && !xts_wr_rsp_valid;
  assign ghash.req_meta = 1'b0;
  assign ghash.req_keyid = e_keyid[gq_idx];
  assign ghash.req_internal = 1'b0;
  assign ghash.req_line = e_line[gq_idx];
  assign ghash.req_data = gq_out[SME_TAG_W+:SME_DATA_W];
  assign ghash.req_mask = gq_out[SME_TAG_W-1:0];
  assign ghash.req_expect = '0;
  assign ghash.req_entry = GH_ENTRY_W'(gq_idx);
  assign gq_pop = ghash.req_valid && ghash.req_ready;

  assign wtag_valid = ghash.rsp_valid;
  assign wtag_idx = IDX_W'(ghash.rsp_entry);
  assign wtag = ghash.rsp_tag;

  // DRAM write queue, cipher results first because they cannot wait
  always_comb begin
    woq_push      = 1'b0;
    woq_push_data = {x1_idx, wdb_strb, wdb_data};
    if (xts_wr_rsp_valid) begin
      woq_push      = 1'b1;
      woq_push_data = {IDX_W'(xts_wr_rsp_entry), {SME_STRB_W{1'b1}}, xts_wr_rsp_data};
    end else if (gq_pop) begin
      woq_push      = 1'b1;
      woq_push_data = {gq_idx, {SME_STRB_W{1'b1}}, gq_out[SME_TAG_W+:SME_DATA_W]};
    end else if (x1_valid && (x1_kind == WSEL_BYP) && !x1_byp_hold) begin
      woq_push = 1'b1;
    end
  end

  // The entry index sits in flops, because the W valid looks up the entry's MAC state
  // by it and goes through sme_axi_out's grant and back as the W ready in one clock
  sme_trk_lineq #(
      .DEPTH (WOQ_DEPTH),
      .WIDTH (WOQ_W),
      .FLOP_W(IDX_W)
  ) u_woq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (woq_push),
      .push_data (woq_push_data),
      .pop       (woq_pop),
      .head_valid(woq_head_valid),
      .head_data (woq_head),
      .count     (woq_count)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      woq_resv <= '0;
    end else begin
      woq_resv <= woq_resv + WOQ_CNT_W'(pick_valid) - WOQ_CNT_W'(woq_pop);
    end
  end

  assign woq_head_idx = woq_head[WOQ_W-1-:IDX_W];
  assign dram_w_valid  = woq_head_valid && slot_avail &&
      (!e_gcm[woq_head_idx] || g_mac_done[woq_head_idx]);
  assign dram_w_idx = SME_DRAM_IDX_W'(slot_idx);
  assign dram_w_line = e_line[woq_head_idx];
  assign dram_w_data = woq_head[SME_DATA_W-1:0];
  assign dram_w_strb = woq_head[SME_DATA_W+:SME_STRB_W];
  assign dram_w_poison = e_poison[woq_head_idx];
  assign woq_pop = dram_w_valid && dram_w_ready;
  assign post_valid = woq_pop;
  assign post_idx = woq_head_idx;

endmodule
