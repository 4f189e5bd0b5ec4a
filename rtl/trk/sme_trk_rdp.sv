// Read side of the tracker, with DRAM read data, XTS decryption, the read return
// buffer and the R beats. An XTS line whose tweaks are already parked goes from the
// DRAM straight into the cipher, and any other line lands in the read return buffer,
// where a parked ciphertext waits for its tweaks and takes a second pass. Decrypted
// data has the buffer's write port first, so landing lines that lose the port queue
// in a small RAM, and decryption starts only while that queue has room for every
// result still in flight.
module sme_trk_rdp
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned LQ_DEPTH = 32,
    localparam int unsigned IDX_W = $clog2(NUM_TRK)
) (
    input logic clk,
    input logic rst_n,

    // DRAM read data
    input logic          dram_r_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Index bits above the entry count are always zero
    input sme_dram_idx_t dram_r_idx,
    // verilator lint_on UNUSEDSIGNAL
    input sme_data_t     dram_r_data,
    input sme_resp_e     dram_r_resp,
    input logic          dram_r_poison,

    // Entry state
    input logic        [NUM_TRK-1:0]            e_xts,
    input logic        [NUM_TRK-1:0]            e_rmw,
    input logic        [NUM_TRK-1:0]            e_has_tw,
    input logic        [NUM_TRK-1:0]            e_last,
    input logic        [NUM_TRK-1:0]            e_err,
    input logic        [NUM_TRK-1:0]            e_reject,
    input sme_keyid_t  [NUM_TRK-1:0]            e_keyid,
    input sme_axi_id_t [NUM_TRK-1:0]            e_axi_id,
    input logic        [NUM_TRK-1:0]            req_redo,
    input logic        [NUM_TRK-1:0]            req_rsp,
    input logic        [NUM_TRK-1:0]            rsp_ready,
    input logic        [NUM_TRK-1:0]            e_isucc_valid,
    input logic        [NUM_TRK-1:0][IDX_W-1:0] e_isucc,

    // Entry events
    output logic          [NUM_TRK-1:0] pick_redo,
    output logic          [NUM_TRK-1:0] pick_rsp,
    output logic                        direct_valid,
    output logic          [  IDX_W-1:0] direct_idx,
    output logic                        rrb_valid,
    output logic          [  IDX_W-1:0] rrb_idx,
    output sme_rrb_kind_e               rrb_kind,
    output logic                        rrb_rmw,
    output logic                        rsp_done_valid,
    output logic          [  IDX_W-1:0] rsp_done_idx,
    output logic                        id_wake_valid,
    output logic          [  IDX_W-1:0] id_wake_idx,

    // XTS decryption
    output logic         xts_rd_valid,
    input  logic         xts_rd_ready,
    output sme_trk_idx_t xts_rd_entry,
    output sme_keyid_t   xts_rd_keyid,
    output sme_data_t    xts_rd_data,
    output sme_data_t    xts_rd_tweaks,
    input  logic         xts_rd_rsp_valid,
    // verilator lint_off UNUSEDSIGNAL
    // Index bits above the entry count are always zero
    input  sme_trk_idx_t xts_rd_rsp_entry,
    // verilator lint_on UNUSEDSIGNAL
    input  sme_data_t    xts_rd_rsp_data,

    // Pad and tweak buffer read port, shared with the write side
    output logic                  ptb_rd_en,
    output logic      [IDX_W-1:0] ptb_rd_addr,
    input  sme_data_t             ptb_rd_data,
    output logic                  ptb_free_wr,

    // Read return buffer read port for the write side's merge
    output logic                  rrb_free_wr,
    input  logic                  rmw_block,
    input  logic                  rrb_rd_en_wr,
    input  logic      [IDX_W-1:0] rrb_rd_addr_wr,
    output sme_data_t             rrb_rd_data,

    // R beats
    output logic        r_valid,
    input  logic        r_ready,
    output sme_axi_id_t r_id,
    output sme_data_t   r_data,
    output sme_resp_e   r_resp,
    output logic        r_last,
    output logic        r_poison,

    // Failed reads for the log
    output logic             fail_valid,
    output logic [IDX_W-1:0] fail_idx,
    output logic             fail_poison
);

  localparam int unsigned LQ_W = SME_DATA_W + IDX_W + 2;
  localparam int unsigned LQ_CNT_W = $clog2(LQ_DEPTH + 1);

  // DRAM return, one cycle after arrival
  logic                         r0_valid;
  logic          [   IDX_W-1:0] r0_idx;
  sme_data_t                    r0_data;
  logic                         r0_err;
  logic                         r0_poison;
  logic                         r0_xts;
  logic                         r0_has_tw;

  // Landing stage
  logic                         r1_valid;
  logic          [   IDX_W-1:0] r1_idx;
  sme_rrb_kind_e                r1_kind;
  sme_data_t                    r1_data;

  // Cipher input
  logic                         cir_valid;
  logic                         cir_from_rrb;
  logic          [   IDX_W-1:0] cir_idx;
  sme_data_t                    cir_data;
  logic                         cir_can_load;
  logic                         cir_load;
  logic          [LQ_CNT_W-1:0] room_q;
  logic                         credit_ok;

  // Second pass of parked lines
  logic                         redo_take;
  logic                         redo_valid;
  logic          [   IDX_W-1:0] redo_idx;
  logic                         redo_any;
  logic                         redo_block;

  // Landing queue
  logic                         lq_push;
  logic                         lq_pop;
  logic                         lq_head_valid;
  logic          [    LQ_W-1:0] lq_head;
  logic          [LQ_CNT_W-1:0] lq_count;

  // Read return buffer
  logic                         rrb_wr_en;
  logic          [   IDX_W-1:0] rrb_wr_addr;
  sme_data_t                    rrb_wr_data;
  sme_rrb_kind_e                rrb_wr_kind;
  logic                         rrb_hold;
  logic                         rrb_rd_en;
  logic          [   IDX_W-1:0] rrb_rd_addr;

  // R output
  logic                         rsp_take;
  logic                         rsp_valid;
  logic          [   IDX_W-1:0] rsp_idx;
  logic                         pick_valid;
  logic          [ NUM_TRK-1:0] pick_onehot;
  logic          [   IDX_W-1:0] pick_idx_rsp;
  logic                         out_valid;
  logic                         out_new;
  logic          [   IDX_W-1:0] out_idx;
  logic                         follow_ok;
  logic                         follow_valid;
  logic          [   IDX_W-1:0] follow_idx;

  // DRAM return
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r0_valid <= 1'b0;
    end else begin
      r0_valid <= dram_r_valid;
    end
  end

  always_ff @(posedge clk) begin
    r0_idx    <= IDX_W'(dram_r_idx);
    r0_data   <= dram_r_data;
    r0_err    <= dram_r_poison || (dram_r_resp != SME_RESP_OKAY);
    r0_poison <= dram_r_poison;
    r0_xts    <= e_xts[IDX_W'(dram_r_idx)];
    r0_has_tw <= e_has_tw[IDX_W'(dram_r_idx)];
  end

  assign fail_valid  = r0_valid && r0_err;
  assign fail_idx    = r0_idx;
  assign fail_poison = r0_poison;

  // Decryption credits. The landing queue plus the decryptions in flight never
  // exceed its depth, so a result that takes the buffer port can always push the
  // landing line it displaces.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= LQ_CNT_W'(LQ_DEPTH);
    end else begin
      room_q <= room_q - LQ_CNT_W'(cir_load) + LQ_CNT_W'(xts_rd_rsp_valid) - LQ_CNT_W'(lq_push) +
          LQ_CNT_W'(lq_pop);
    end
  end

  assign credit_ok    = (room_q != '0);
  assign cir_can_load = !cir_valid || xts_rd_ready;
  assign direct_valid = r0_valid && r0_xts && r0_has_tw && !r0_err && cir_can_load && credit_ok;
  assign direct_idx   = r0_idx;

  // Parked lines wait for the direct path and for the buffers
  assign rrb_hold     = (out_valid && !r_ready) || (cir_valid && cir_from_rrb && !xts_rd_ready);
  assign redo_take    = cir_can_load && !direct_valid && credit_ok && !rrb_hold;
  assign redo_block   = redo_any && redo_take;

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_redo_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_redo),
      .req_now    (req_redo),
      .attr       ('0),
      .take       (redo_take),
      .pick_valid (redo_valid),
      .pick_onehot(pick_redo),
      .pick_idx   (redo_idx),
      // No attribute needed
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .any_q      (redo_any)
  );

  // Cipher input register
  assign cir_load = direct_valid || redo_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cir_valid <= 1'b0;
    end else begin
      cir_valid <= cir_load || (cir_valid && !xts_rd_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (direct_valid) begin
      cir_from_rrb <= 1'b0;
      cir_idx      <= r0_idx;
      cir_data     <= r0_data;
    end else if (redo_valid) begin
      cir_from_rrb <= 1'b1;
      cir_idx      <= redo_idx;
    end
  end

  assign xts_rd_valid  = cir_valid;
  assign xts_rd_entry  = SME_TRK_IDX_W'(cir_idx);
  assign xts_rd_keyid  = e_keyid[cir_idx];
  assign xts_rd_data   = cir_from_rrb ? rrb_rd_data : cir_data;
  assign xts_rd_tweaks = ptb_rd_data;

  assign ptb_rd_en     = cir_load;
  assign ptb_rd_addr   = direct_valid ? r0_idx : redo_idx;
  assign ptb_free_wr   = cir_can_load && !direct_valid && !redo_block;

  // Landing stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r0_valid && !direct_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_idx  <= r0_idx;
    r1_data <= r0_data;
    if (r0_err) begin
      r1_kind <= SME_RRB_ERR;
    end else begin
      r1_kind <= r0_xts ? SME_RRB_PARK : SME_RRB_DATA;
    end
  end

  // Buffer write port, decrypted data first
  assign lq_pop  = !xts_rd_rsp_valid && lq_head_valid;
  assign lq_push = r1_valid && (xts_rd_rsp_valid || lq_head_valid);

  sme_trk_lineq #(
      .DEPTH(LQ_DEPTH),
      .WIDTH(LQ_W)
  ) u_lq (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (lq_push),
      .push_data ({r1_kind, r1_idx, r1_data}),
      .pop       (lq_pop),
      .head_valid(lq_head_valid),
      .head_data (lq_head),
      .count     (lq_count)
  );

  always_comb begin
    rrb_wr_en   = 1'b1;
    rrb_wr_addr = r1_idx;
    rrb_wr_data = r1_data;
    rrb_wr_kind = r1_kind;
    if (xts_rd_rsp_valid) begin
      rrb_wr_addr = IDX_W'(xts_rd_rsp_entry);
      rrb_wr_data = xts_rd_rsp_data;
      rrb_wr_kind = SME_RRB_PLAIN;
    end else if (lq_head_valid) begin
      rrb_wr_addr = lq_head[SME_DATA_W+:IDX_W];
      rrb_wr_data = lq_head[SME_DATA_W-1:0];
      rrb_wr_kind = sme_rrb_kind_e'(lq_head[SME_DATA_W+IDX_W+:2]);
    end else if (!r1_valid) begin
      rrb_wr_en = 1'b0;
    end
  end

  // Entries see the write one cycle later, which keeps the lookup off their paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrb_valid <= 1'b0;
    end else begin
      rrb_valid <= rrb_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    rrb_idx  <= rrb_wr_addr;
    rrb_kind <= rrb_wr_kind;
    rrb_rmw  <= e_rmw[rrb_wr_addr];
  end

  // Buffer read port, parked lines first and R last
  assign rrb_free_wr = !rrb_hold && !redo_block;
  assign rsp_take    = !rrb_hold && !redo_block && !rmw_block;

  always_comb begin
    rrb_rd_en   = 1'b1;
    rrb_rd_addr = rsp_idx;
    if (redo_valid) begin
      rrb_rd_addr = redo_idx;
    end else if (rrb_rd_en_wr) begin
      rrb_rd_addr = rrb_rd_addr_wr;
    end else if (!rsp_valid) begin
      rrb_rd_en = 1'b0;
    end
  end

  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_DATA_W)
  ) u_rrb (
      .clk    (clk),
      .wr_en  (rrb_wr_en),
      .wr_addr(rrb_wr_addr),
      .wr_data(rrb_wr_data),
      .rd_en  (rrb_rd_en),
      .rd_addr(rrb_rd_addr),
      .rd_data(rrb_rd_data)
  );

  // R beats
  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_rsp_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_rsp),
      .req_now    (req_rsp),
      .attr       ('0),
      .take       (rsp_take && !follow_ok),
      .pick_valid (pick_valid),
      .pick_onehot(pick_onehot),
      .pick_idx   (pick_idx_rsp),
      // No attribute, and only the parked-line picker needs to know whether it may pick
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      .any_q      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // The successor of the beat just picked may follow it in the next cycle, which
  // keeps a burst streaming without a pass through the picker
  assign follow_idx    = e_isucc[out_idx];
  assign follow_ok     = out_new && e_isucc_valid[out_idx] && rsp_ready[follow_idx];
  assign follow_valid  = follow_ok && rsp_take;
  assign id_wake_valid = out_new && e_isucc_valid[out_idx];
  assign id_wake_idx   = follow_idx;

  assign rsp_valid     = pick_valid || follow_valid;
  assign rsp_idx       = follow_valid ? follow_idx : pick_idx_rsp;

  always_comb begin
    pick_rsp = pick_onehot;
    if (follow_valid) begin
      pick_rsp[follow_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_new   <= 1'b0;
    end else begin
      out_valid <= rsp_valid || (out_valid && !r_ready);
      out_new   <= rsp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) begin
      out_idx <= rsp_idx;
    end
  end

  assign r_valid        = out_valid;
  assign r_id           = e_axi_id[out_idx];
  assign r_data         = e_err[out_idx] ? '0 : rrb_rd_data;
  assign r_resp         = e_err[out_idx] ? SME_RESP_SLVERR : SME_RESP_OKAY;
  assign r_last         = e_last[out_idx];
  assign r_poison       = e_err[out_idx] && !e_reject[out_idx];
  assign rsp_done_valid = out_valid && r_ready;
  assign rsp_done_idx   = out_idx;

endmodule
