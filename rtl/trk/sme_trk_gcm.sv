// Integrity side of the tracker entries. A GCM line asks for its counter once it may
// go, and a read asks for its MAC slot in the same pick. The counter response starts
// its four counter-mode pads on the data group and its tag mask on the mask lane, all
// with the IV fixed there. The entry is settled once every one of these has come back.
// A write's tag goes to its MAC slot here as well, and the DRAM write waits until the
// cache has taken it.
module sme_trk_gcm
  import sme_pkg::*;
#(
    parameter  int unsigned NUM_TRK = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK)
) (
    input logic clk,
    input logic rst_n,

    // Region size, for the line index
    input logic [2:0] prot_size_sel,

    // Entry state
    input sme_line_t  [NUM_TRK-1:0] e_line,
    input sme_keyid_t [NUM_TRK-1:0] e_keyid,

    // Counter request wanted, with or without increment. A kept write takes the counter
    // as it is, which is minor 0 after its own page's re-encryption.
    input logic [NUM_TRK-1:0] start,
    input logic [NUM_TRK-1:0] start_inc,
    input logic [NUM_TRK-1:0] start_keep,

    // Controller error or poison seen on the line's DRAM read
    input logic             derr_valid,
    input logic [IDX_W-1:0] derr_idx,

    // Metadata cache
    sme_meta_if.trk meta,

    // Pads and masks
           sme_aes_if.client aes_rd,
           sme_aes_if.client aes_wr,
           sme_aes_if.client aes_mask,
    input  logic             pad_allow,
    output logic             pad_want,

    // Pads into the pad and tweak buffer
    output logic                  pad_rsp_valid,
    output logic      [IDX_W-1:0] pad_rsp_idx,
    output sme_data_t             pad_rsp_data,

    // Tags of written lines
    input logic                 wtag_valid,
    input logic [    IDX_W-1:0] wtag_idx,
    input logic [SME_TAG_W-1:0] wtag,

    // Mask and MAC slot read, on the pad buffer's read address
    input  logic                      buf_rd_en,
    input  logic [         IDX_W-1:0] buf_rd_addr,
    output logic [     SME_TAG_W-1:0] mask_rd_data,
    output logic [SME_MAC_SLOT_W-1:0] slot_rd_data,

    // Entry results
    output logic [NUM_TRK-1:0] g_ready,
    output logic [NUM_TRK-1:0] g_pend,
    output logic [NUM_TRK-1:0] g_zero,
    output logic [NUM_TRK-1:0] g_mfail,
    output logic [NUM_TRK-1:0] g_derr,
    output logic [NUM_TRK-1:0] g_mac_done,

    // Writes that cannot take a counter, dropped through the read return buffer
    output logic             drop_valid,
    output logic [IDX_W-1:0] drop_idx,
    input  logic             drop_take,

    // Writes whose minor would pass 63, held for re-encryption
    output logic             ovf_valid,
    output logic [IDX_W-1:0] ovf_idx
);

  localparam int unsigned CNT_W = $clog2(NUM_TRK + 1);
  localparam int unsigned INDEX_W = SME_LINE_INDEX_W;
  localparam int unsigned PQ_W = IDX_W + SME_KEYID_W + SME_IV_W;
  localparam int unsigned MWQ_W = IDX_W + SME_TAG_W;
  localparam int unsigned INDEX_LOW_W = SME_REGION_LOG2_MIN - SME_LINE_SIZE_LOG2;
  localparam int unsigned TAG_W = aes_rd.TAG_W;
  localparam int unsigned META_ENTRY_W = meta.ENTRY_W;

  // Per-entry flags
  logic [NUM_TRK-1:0] need_q;
  logic [NUM_TRK-1:0] inc_q;
  logic [NUM_TRK-1:0] keep_q;
  logic [NUM_TRK-1:0] got_q;
  logic [NUM_TRK-1:0] pend_ctr_q;
  logic [NUM_TRK-1:0] pend_mac_q;
  logic [NUM_TRK-1:0] pend_pad_q;
  logic [NUM_TRK-1:0] pend_mask_q;
  logic [NUM_TRK-1:0] drop_q;
  logic [NUM_TRK-1:0] ctr_fail_q;
  logic [NUM_TRK-1:0] mac_fail_q;

  // Counter requests
  logic ctr_take;
  logic ctr_pick_valid;
  logic [NUM_TRK-1:0] ctr_pick_onehot;
  logic [IDX_W-1:0] ctr_pick_idx;
  logic ctr_valid_q;
  logic [IDX_W-1:0] ctr_idx_q;

  // Counter response, decoded
  logic [IDX_W-1:0] rsp_idx;
  logic rsp_zero;
  logic rsp_more;
  logic rsp_drop;
  logic rsp_ovf;
  logic c1_valid;
  logic c1_wr;
  logic [IDX_W-1:0] c1_idx;
  logic [SME_MAJOR_W-1:0] c1_major;
  logic [SME_MINOR_W-1:0] c1_minor;
  logic [INDEX_W-1:0] c1_index;
  logic [INDEX_W-1:0] index_mask;
  logic [SME_IV_W-1:0] c1_iv;
  logic [PQ_W-1:0] c1_item;

  // Pad and mask queues
  logic prd_pop;
  logic prd_head_valid;
  logic [PQ_W-1:0] prd_head;
  logic pwr_pop;
  logic pwr_head_valid;
  logic [PQ_W-1:0] pwr_head;
  logic msk_pop;
  logic msk_head_valid;
  logic [PQ_W-1:0] msk_head;

  // MAC requests
  logic mrd_push;
  logic [0:0][IDX_W-1:0] mrd_head;
  logic [CNT_W-1:0] mrd_count;
  logic mrd_pop;
  logic mwq_pop;
  logic mwq_head_valid;
  logic [MWQ_W-1:0] mwq_head;
  logic mac_take;
  logic mac_valid_q;
  logic mac_write_q;
  logic [IDX_W-1:0] mac_idx_q;
  logic [SME_TAG_W-1:0] mac_tag_q;

  // Drops
  logic [CNT_W-1:0] drop_count;
  logic [0:0][IDX_W-1:0] drop_head;

  logic [IDX_W-1:0] prd_rsp_idx;
  logic [IDX_W-1:0] pwr_rsp_idx;
  logic [IDX_W-1:0] msk_rsp_idx;
  logic [IDX_W-1:0] mac_rsp_idx;

  assign rsp_idx = IDX_W'(meta.ctr_rsp_entry);
  assign rsp_zero = (meta.ctr_rsp_major == '0) && (meta.ctr_rsp_minor == '0);
  assign rsp_drop = inc_q[rsp_idx] && meta.ctr_rsp_fail;
  assign rsp_ovf = inc_q[rsp_idx] && !meta.ctr_rsp_fail && meta.ctr_rsp_overflow;
  assign rsp_more = !meta.ctr_rsp_fail && !rsp_ovf && (inc_q[rsp_idx] || !rsp_zero);

  assign ovf_valid = meta.ctr_rsp_valid && rsp_ovf;
  assign ovf_idx = rsp_idx;

  assign prd_rsp_idx = IDX_W'(aes_rd.rsp_tag);
  assign pwr_rsp_idx = IDX_W'(aes_wr.rsp_tag);
  assign msk_rsp_idx = IDX_W'(aes_mask.rsp_tag);
  assign mac_rsp_idx = IDX_W'(meta.mac_rsp_entry);

  // Entry flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_q      <= '0;
      inc_q       <= '0;
      keep_q      <= '0;
      got_q       <= '0;
      pend_ctr_q  <= '0;
      pend_mac_q  <= '0;
      pend_pad_q  <= '0;
      pend_mask_q <= '0;
      drop_q      <= '0;
      ctr_fail_q  <= '0;
      mac_fail_q  <= '0;
      g_zero      <= '0;
      g_derr      <= '0;
      g_mac_done  <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (start[i]) begin
          need_q[i]     <= 1'b1;
          inc_q[i]      <= start_inc[i];
          keep_q[i]     <= start_keep[i];
          got_q[i]      <= 1'b0;
          drop_q[i]     <= 1'b0;
          g_zero[i]     <= 1'b0;
          ctr_fail_q[i] <= 1'b0;
          mac_fail_q[i] <= 1'b0;
          g_derr[i]     <= 1'b0;
          g_mac_done[i] <= 1'b0;
        end else begin
          if (ctr_pick_onehot[i]) begin
            need_q[i]     <= 1'b0;
            pend_ctr_q[i] <= 1'b1;
            pend_mac_q[i] <= !inc_q[i];
          end
          if (meta.ctr_rsp_valid && (rsp_idx == IDX_W'(i))) begin
            pend_ctr_q[i]  <= 1'b0;
            got_q[i]       <= !rsp_drop && !rsp_ovf;
            drop_q[i]      <= rsp_drop;
            g_zero[i]      <= !inc_q[i] && rsp_zero;
            ctr_fail_q[i]  <= meta.ctr_rsp_fail;
            pend_pad_q[i]  <= rsp_more;
            pend_mask_q[i] <= rsp_more;
          end
          if (aes_rd.rsp_valid && (prd_rsp_idx == IDX_W'(i))) begin
            pend_pad_q[i] <= 1'b0;
          end
          if (aes_wr.rsp_valid && (pwr_rsp_idx == IDX_W'(i))) begin
            pend_pad_q[i] <= 1'b0;
          end
          if (aes_mask.rsp_valid && (msk_rsp_idx == IDX_W'(i))) begin
            pend_mask_q[i] <= 1'b0;
          end
          if (meta.mac_rsp_valid && (mac_rsp_idx == IDX_W'(i))) begin
            pend_mac_q[i] <= 1'b0;
            mac_fail_q[i] <= meta.mac_rsp_fail;
          end
          if (mac_valid_q && mac_write_q && meta.mac_req_ready && (mac_idx_q == IDX_W'(i))) begin
            g_mac_done[i] <= 1'b1;
          end
          if (drop_take && drop_valid && (drop_idx == IDX_W'(i))) begin
            drop_q[i] <= 1'b0;
          end
          if (derr_valid && (derr_idx == IDX_W'(i))) begin
            g_derr[i] <= 1'b1;
          end
        end
      end
    end
  end

  assign g_ready  = got_q & ~pend_mac_q & ~pend_pad_q & ~pend_mask_q;
  assign g_pend   = need_q | pend_ctr_q | pend_mac_q | pend_pad_q | pend_mask_q | drop_q;

  // A zero counter needs no slot, so a failed MAC fill does not fail its line
  assign g_mfail  = ctr_fail_q | (mac_fail_q & ~g_zero);

  // Counter requests
  assign ctr_take = !ctr_valid_q || meta.ctr_req_ready;

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_ctr_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (need_q),
      .req_now    (need_q),
      .attr       ('0),
      .take       (ctr_take),
      .pick_valid (ctr_pick_valid),
      .pick_onehot(ctr_pick_onehot),
      .pick_idx   (ctr_pick_idx),
      // No attribute needed, and nothing waits on the picker
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      .any_q      ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_valid_q <= 1'b0;
    end else begin
      ctr_valid_q <= ctr_pick_valid || (ctr_valid_q && !meta.ctr_req_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (ctr_pick_valid) begin
      ctr_idx_q <= ctr_pick_idx;
    end
  end

  assign meta.ctr_req_valid = ctr_valid_q;
  assign meta.ctr_req_inc   = inc_q[ctr_idx_q] && !keep_q[ctr_idx_q];
  assign meta.ctr_req_roll  = 1'b0;

  // The tracker takes its counter field by field
  /* verilator lint_off UNUSEDSIGNAL */
  sme_data_t ctr_line_unused;
  assign ctr_line_unused = meta.ctr_rsp_line;
  /* verilator lint_on UNUSEDSIGNAL */
  assign meta.ctr_req_line = e_line[ctr_idx_q];
  assign meta.ctr_req_keyid = e_keyid[ctr_idx_q];
  assign meta.ctr_req_entry = META_ENTRY_W'(ctr_idx_q);

  // IV of the counter just returned. The region base is aligned to the region size, so
  // the line index is the low bits of the line number.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
    end else begin
      c1_valid <= meta.ctr_rsp_valid && rsp_more;
    end
  end

  always_ff @(posedge clk) begin
    c1_wr    <= inc_q[rsp_idx];
    c1_idx   <= rsp_idx;
    c1_major <= meta.ctr_rsp_major;
    c1_minor <= meta.ctr_rsp_minor;
    c1_index <= INDEX_W'(e_line[rsp_idx]);
  end

  always_comb begin
    index_mask = '0;
    for (int unsigned b = 0; b < INDEX_W; b++) begin
      index_mask[b] = (b < INDEX_LOW_W + 32'(prot_size_sel));
    end
  end

  assign c1_iv   = {c1_index & index_mask, c1_major, c1_minor, 4'b0000};
  assign c1_item = {c1_idx, e_keyid[c1_idx], c1_iv};

  // Pad queues, one per data group requester, and the mask queue. Each entry is in a
  // queue at most once, so a queue as deep as the tracker never overflows.
  sme_trk_lineq #(
      .DEPTH(NUM_TRK),
      .WIDTH(PQ_W)
  ) u_prd_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (c1_valid && !c1_wr),
      .push_data (c1_item),
      .pop       (prd_pop),
      .head_valid(prd_head_valid),
      .head_data (prd_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sme_trk_lineq #(
      .DEPTH(NUM_TRK),
      .WIDTH(PQ_W)
  ) u_pwr_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (c1_valid && c1_wr),
      .push_data (c1_item),
      .pop       (pwr_pop),
      .head_valid(pwr_head_valid),
      .head_data (pwr_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sme_trk_lineq #(
      .DEPTH(NUM_TRK),
      .WIDTH(PQ_W)
  ) u_msk_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (c1_valid),
      .push_data (c1_item),
      .pop       (msk_pop),
      .head_valid(msk_head_valid),
      .head_data (msk_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Pads, blocks inc32(J0) to inc32^4(J0)
  assign pad_want = prd_head_valid || pwr_head_valid;

  assign aes_rd.req_valid = prd_head_valid && pad_allow;
  assign aes_rd.req_keyid = prd_head[SME_IV_W+:SME_KEYID_W];
  assign aes_rd.req_internal = 1'b0;
  assign aes_rd.req_key_sel = SME_KSEL_ENC;
  assign aes_rd.req_tag = TAG_W'(prd_head[PQ_W-1-:IDX_W]);
  assign prd_pop = aes_rd.req_valid && aes_rd.req_ready;

  assign aes_wr.req_valid = pwr_head_valid && pad_allow;
  assign aes_wr.req_keyid = pwr_head[SME_IV_W+:SME_KEYID_W];
  assign aes_wr.req_internal = 1'b0;
  assign aes_wr.req_key_sel = SME_KSEL_ENC;
  assign aes_wr.req_tag = TAG_W'(pwr_head[PQ_W-1-:IDX_W]);
  assign pwr_pop = aes_wr.req_valid && aes_wr.req_ready;

  for (genvar k = 0; k < SME_LINE_BLOCKS; k++) begin : g_pad_block
    assign aes_rd.req_data[k*SME_BLOCK_W+:SME_BLOCK_W] = sme_ctr_block(
        prd_head[SME_IV_W-1:0], 32'(k + 2)
    );
    assign aes_wr.req_data[k*SME_BLOCK_W+:SME_BLOCK_W] = sme_ctr_block(
        pwr_head[SME_IV_W-1:0], 32'(k + 2)
    );
  end

  // Tag mask E(K, J0)
  assign aes_mask.req_valid = msk_head_valid;
  assign aes_mask.req_keyid = msk_head[SME_IV_W+:SME_KEYID_W];
  assign aes_mask.req_internal = 1'b0;
  assign aes_mask.req_key_sel = SME_KSEL_ENC;
  assign aes_mask.req_data = sme_ctr_block(msk_head[SME_IV_W-1:0], 32'd1);
  assign aes_mask.req_tag = TAG_W'(msk_head[PQ_W-1-:IDX_W]);
  assign msk_pop = aes_mask.req_valid && aes_mask.req_ready;

  // Pad results, one data group result per clock
  assign pad_rsp_valid = aes_rd.rsp_valid || aes_wr.rsp_valid;
  assign pad_rsp_idx = aes_rd.rsp_valid ? prd_rsp_idx : pwr_rsp_idx;
  assign pad_rsp_data = aes_rd.rsp_valid ? aes_rd.rsp_data : aes_wr.rsp_data;

  // Masks and MAC slots of reads, read together with the pads
  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_TAG_W)
  ) u_mask (
      .clk    (clk),
      .wr_en  (aes_mask.rsp_valid),
      .wr_addr(msk_rsp_idx),
      .wr_data(aes_mask.rsp_data[SME_TAG_W-1:0]),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(mask_rd_data)
  );

  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_MAC_SLOT_W)
  ) u_slot (
      .clk    (clk),
      .wr_en  (meta.mac_rsp_valid),
      .wr_addr(mac_rsp_idx),
      .wr_data(meta.mac_rsp_slot),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(slot_rd_data)
  );

  // MAC requests, slot writes first because a DRAM write waits on each. A read's slot
  // request leaves with its counter request, so a cold read waits for one metadata miss
  // instead of two in a row.
  // Taken from the one-hot pick, to keep the index encode and a 128-way mux off the path
  assign mrd_push = |(ctr_pick_onehot & ~inc_q);

  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (1),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_mrd_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mrd_push),
      .push_idx  (ctr_pick_idx),
      .pop_count (mrd_pop),
      .head      (mrd_head),
      .count     (mrd_count)
  );

  sme_trk_lineq #(
      .DEPTH(NUM_TRK),
      .WIDTH(MWQ_W)
  ) u_mwr_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (wtag_valid),
      .push_data ({wtag_idx, wtag}),
      .pop       (mwq_pop),
      .head_valid(mwq_head_valid),
      .head_data (mwq_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mac_take = !mac_valid_q || meta.mac_req_ready;
  assign mwq_pop  = mac_take && mwq_head_valid;
  assign mrd_pop  = mac_take && !mwq_head_valid && (mrd_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid_q <= 1'b0;
    end else begin
      mac_valid_q <= mwq_pop || mrd_pop || (mac_valid_q && !meta.mac_req_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (mwq_pop) begin
      mac_write_q <= 1'b1;
      mac_idx_q   <= mwq_head[MWQ_W-1-:IDX_W];
      mac_tag_q   <= mwq_head[SME_TAG_W-1:0];
    end else if (mrd_pop) begin
      mac_write_q <= 1'b0;
      mac_idx_q   <= mrd_head[0];
      mac_tag_q   <= '0;
    end
  end

  assign meta.mac_req_valid = mac_valid_q;
  assign meta.mac_req_write = mac_write_q;
  assign meta.mac_req_line  = e_line[mac_idx_q];
  assign meta.mac_req_tag   = mac_tag_q;
  assign meta.mac_req_keyid = e_keyid[mac_idx_q];
  assign meta.mac_req_entry = META_ENTRY_W'(mac_idx_q);

  // Dropped writes
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (1),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_drop_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(meta.ctr_rsp_valid && rsp_drop),
      .push_idx  (rsp_idx),
      .pop_count (drop_take && drop_valid),
      .head      (drop_head),
      .count     (drop_count)
  );

  assign drop_valid = (drop_count != '0);
  assign drop_idx   = drop_head[0];

endmodule
