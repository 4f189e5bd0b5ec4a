// Integrity side of the tracker entries. A GCM line asks for its counter once it may
// go, and a read asks for its MAC slot in the same pick. The counter answer starts its
// four counter-mode pads on the data group and its tag mask on the mask lane, all with
// the IV fixed there. The entry is settled once every one of these has come back. A
// write's tag goes to its MAC slot here as well, and the DRAM write waits until the
// cache has taken it. Answers come from the bank pipelines and from the wait lists, up
// to two of each kind per clock, and one handed back with again is sent again.
module sme_trk_gcm
  import sme_pkg::*;
#(
    parameter  int unsigned NUM_TRK       = 128,
    // A MAC write counts as taken at its answer instead of at the request handshake
    parameter  bit          MAC_WRITE_ACK = 1'b0,
    localparam int unsigned IDX_W         = $clog2(NUM_TRK)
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

    // Counter requests handed back, and those of them that the page hold lets go again
    output logic [NUM_TRK-1:0] again,
    input  logic [NUM_TRK-1:0] again_go,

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
    output logic [1:0]            ovf_valid,
    output logic [1:0][IDX_W-1:0] ovf_idx
);

  localparam int unsigned CNT_W = $clog2(NUM_TRK + 1);
  localparam int unsigned INDEX_W = SME_LINE_INDEX_W;
  localparam int unsigned PQ_W = IDX_W + SME_KEYID_W + SME_IV_W;
  localparam int unsigned INDEX_LOW_W = SME_REGION_LOG2_MIN - SME_LINE_SIZE_LOG2;
  localparam int unsigned TAG_W = aes_rd.TAG_W;
  localparam int unsigned META_ENTRY_W = meta.ENTRY_W;

  // Answer channels: 0 is the bank pipeline, 1 the wait lists
  localparam int unsigned CH = 2;

  // Per-entry flags
  logic [NUM_TRK-1:0] need_q;
  logic [NUM_TRK-1:0] inc_q;
  logic [NUM_TRK-1:0] keep_q;
  logic [NUM_TRK-1:0] got_q;
  logic [NUM_TRK-1:0] pend_ctr_q;
  logic [NUM_TRK-1:0] pend_mac_q;
  logic [NUM_TRK-1:0] asked_mac_q;
  logic [NUM_TRK-1:0] pend_pad_q;
  logic [NUM_TRK-1:0] pend_mask_q;
  logic [NUM_TRK-1:0] drop_q;
  logic [NUM_TRK-1:0] ctr_fail_q;
  logic [NUM_TRK-1:0] mac_fail_q;
  logic [NUM_TRK-1:0] mac_wr_out_q;

  // Counter requests
  logic ctr_take;
  logic ctr_pick_valid;
  logic [NUM_TRK-1:0] ctr_pick_onehot;
  logic [IDX_W-1:0] ctr_pick_idx;
  logic ctr_valid_q;
  logic [IDX_W-1:0] ctr_idx_q;
  logic ctr_inc_q;
  sme_line_t ctr_line_q;
  sme_keyid_t ctr_keyid_q;

  // Counter answers, decoded per channel
  logic [CH-1:0] ca_valid;
  logic [CH-1:0][IDX_W-1:0] ca_idx;
  logic [CH-1:0][SME_MAJOR_W-1:0] ca_major;
  logic [CH-1:0][SME_MINOR_W-1:0] ca_minor;
  logic [CH-1:0] ca_fail;
  logic [CH-1:0] ca_over;
  logic [CH-1:0] ca_again;
  logic [CH-1:0] ca_inc;
  logic [CH-1:0] ca_zero;
  logic [CH-1:0] ca_drop;
  logic [CH-1:0] ca_ovf;
  logic [CH-1:0] ca_more;
  logic [CH-1:0] ca_back;

  // IV step, one per channel
  logic [CH-1:0] c1_valid;
  logic [CH-1:0] c1_wr;
  logic [CH-1:0][IDX_W-1:0] c1_idx;
  logic [CH-1:0][SME_MAJOR_W-1:0] c1_major;
  logic [CH-1:0][SME_MINOR_W-1:0] c1_minor;
  logic [CH-1:0][INDEX_W-1:0] c1_index;
  logic [CH-1:0][PQ_W-1:0] c1_item;
  logic [INDEX_W-1:0] index_mask;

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

  // MAC answers, decoded per channel
  logic [CH-1:0] ma_valid;
  logic [CH-1:0][IDX_W-1:0] ma_idx;
  logic [CH-1:0] ma_again;
  logic [CH-1:0] ma_fail;
  logic [CH-1:0][SME_MAC_SLOT_W-1:0] ma_slot;
  logic [CH-1:0] ma_wr;
  logic [CH-1:0] ma_rd_slot;

  // MAC requests
  logic [2:0] mrd_push;
  logic [2:0][IDX_W-1:0] mrd_push_idx;
  logic [0:0][IDX_W-1:0] mrd_head;
  logic [CNT_W-1:0] mrd_count;
  logic mrd_pop;
  logic [2:0] mwr_push;
  logic [2:0][IDX_W-1:0] mwr_push_idx;
  logic [0:0][IDX_W-1:0] mwr_head;
  logic [CNT_W-1:0] mwr_count;
  logic mwr_pop;
  logic mac_take;
  logic mac_valid_q;
  logic mac_write_q;
  logic [IDX_W-1:0] mac_idx_q;
  logic [SME_TAG_W-1:0] wtag_rd_data;
  logic mac_wr_taken;
  logic out_take;
  logic out_load;
  logic out_valid_q;
  logic out_write_q;
  logic [IDX_W-1:0] out_idx_q;
  sme_line_t out_line_q;
  logic [SME_TAG_W-1:0] out_tag_q;
  sme_keyid_t out_keyid_q;

  // Drops
  logic [CNT_W-1:0] drop_count;
  logic [0:0][IDX_W-1:0] drop_head;

  logic [IDX_W-1:0] prd_rsp_idx;
  logic [IDX_W-1:0] pwr_rsp_idx;
  logic [IDX_W-1:0] msk_rsp_idx;

  // Counter answers
  assign ca_valid = {meta.ctr_ans_valid, meta.ctr_rsp_valid};
  assign ca_idx   = {IDX_W'(meta.ctr_ans_entry), IDX_W'(meta.ctr_rsp_entry)};
  assign ca_major = {meta.ctr_ans_major, meta.ctr_rsp_major};
  assign ca_minor = {meta.ctr_ans_minor, meta.ctr_rsp_minor};
  assign ca_fail  = {meta.ctr_ans_fail, meta.ctr_rsp_fail};
  assign ca_over  = {meta.ctr_ans_overflow, meta.ctr_rsp_overflow};
  assign ca_again = {meta.ctr_ans_again, meta.ctr_rsp_again};

  // The tracker takes its counter field by field
  /* verilator lint_off UNUSEDSIGNAL */
  sme_data_t [CH-1:0] ctr_line_unused;
  assign ctr_line_unused = {meta.ctr_ans_line, meta.ctr_rsp_line};
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar k = 0; k < CH; k++) begin : g_ctr_ans
    assign ca_inc[k] = inc_q[ca_idx[k]];
    assign ca_zero[k] = (ca_major[k] == '0) && (ca_minor[k] == '0);
    assign ca_back[k] = ca_valid[k] && ca_again[k];
    assign ca_drop[k] = !ca_again[k] && ca_inc[k] && ca_fail[k];
    assign ca_ovf[k] = !ca_again[k] && ca_inc[k] && !ca_fail[k] && ca_over[k];
    assign ca_more[k] = !ca_again[k] && !ca_fail[k] && !ca_ovf[k] && (ca_inc[k] || !ca_zero[k]);
    assign ovf_valid[k] = ca_valid[k] && ca_ovf[k];
    assign ovf_idx[k] = ca_idx[k];
  end

  always_comb begin
    again = '0;
    for (int unsigned k = 0; k < CH; k++) begin
      if (ca_back[k]) again[ca_idx[k]] = 1'b1;
    end
  end

  // MAC answers. An entry has at most one MAC request out, so its own flag tells a
  // write's answer from a read's.
  assign ma_valid = {meta.mac_ans_valid, meta.mac_rsp_valid};
  assign ma_idx   = {IDX_W'(meta.mac_ans_entry), IDX_W'(meta.mac_rsp_entry)};
  assign ma_again = {meta.mac_ans_again, meta.mac_rsp_again};
  assign ma_fail  = {meta.mac_ans_fail, meta.mac_rsp_fail};
  assign ma_slot  = {meta.mac_ans_slot, meta.mac_rsp_slot};

  for (genvar k = 0; k < CH; k++) begin : g_mac_ans
    assign ma_wr[k] = mac_wr_out_q[ma_idx[k]];
    assign ma_rd_slot[k] = ma_valid[k] && !ma_again[k] && !ma_wr[k];
  end

  assign prd_rsp_idx  = IDX_W'(aes_rd.rsp_tag);
  assign pwr_rsp_idx  = IDX_W'(aes_wr.rsp_tag);
  assign msk_rsp_idx  = IDX_W'(aes_mask.rsp_tag);

  assign mac_wr_taken = out_valid_q && out_write_q && meta.mac_req_ready;

  // Entry flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_q       <= '0;
      inc_q        <= '0;
      keep_q       <= '0;
      got_q        <= '0;
      pend_ctr_q   <= '0;
      pend_mac_q   <= '0;
      asked_mac_q  <= '0;
      pend_pad_q   <= '0;
      pend_mask_q  <= '0;
      drop_q       <= '0;
      ctr_fail_q   <= '0;
      mac_fail_q   <= '0;
      mac_wr_out_q <= '0;
      g_zero       <= '0;
      g_derr       <= '0;
      g_mac_done   <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (start[i]) begin
          need_q[i]       <= 1'b1;
          inc_q[i]        <= start_inc[i];
          keep_q[i]       <= start_keep[i];
          got_q[i]        <= 1'b0;
          drop_q[i]       <= 1'b0;
          asked_mac_q[i]  <= 1'b0;
          g_zero[i]       <= 1'b0;
          ctr_fail_q[i]   <= 1'b0;
          mac_fail_q[i]   <= 1'b0;
          mac_wr_out_q[i] <= 1'b0;
          g_derr[i]       <= 1'b0;
          g_mac_done[i]   <= 1'b0;
        end else begin
          if (ctr_pick_onehot[i]) begin
            need_q[i]     <= 1'b0;
            pend_ctr_q[i] <= 1'b1;
            if (inc_q[i]) begin
              pend_mac_q[i] <= 1'b0;
            end else if (!asked_mac_q[i]) begin
              pend_mac_q[i]  <= 1'b1;
              asked_mac_q[i] <= 1'b1;
            end
          end

          // Counter answers. One handed back is asked again at once, or later by the
          // page hold, which takes it as a line that has not taken a counter yet.
          for (int unsigned k = 0; k < CH; k++) begin
            if (ca_valid[k] && (ca_idx[k] == IDX_W'(i))) begin
              pend_ctr_q[i] <= 1'b0;
              if (ca_again[k]) begin
                need_q[i] <= again_go[i];
              end else begin
                got_q[i]       <= !ca_drop[k] && !ca_ovf[k];
                drop_q[i]      <= ca_drop[k];
                g_zero[i]      <= !inc_q[i] && ca_zero[k];
                ctr_fail_q[i]  <= ca_fail[k];
                pend_pad_q[i]  <= ca_more[k];
                pend_mask_q[i] <= ca_more[k];
              end
            end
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

          // MAC answers. A read handed back waits in the read queue again, and a write
          // in the write queue with the tag kept for it.
          for (int unsigned k = 0; k < CH; k++) begin
            if (ma_valid[k] && (ma_idx[k] == IDX_W'(i))) begin
              if (ma_wr[k]) begin
                mac_wr_out_q[i] <= 1'b0;
                g_mac_done[i]   <= !ma_again[k];
              end else if (!ma_again[k]) begin
                pend_mac_q[i] <= 1'b0;
                mac_fail_q[i] <= ma_fail[k];
              end
            end
          end
          if (mac_wr_taken && (out_idx_q == IDX_W'(i))) begin
            mac_wr_out_q[i] <= 1'b1;
            g_mac_done[i]   <= !MAC_WRITE_ACK;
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

  // The request's fields are taken at the pick, and the entry keeps them while it waits
  always_ff @(posedge clk) begin
    if (ctr_pick_valid) begin
      ctr_idx_q   <= ctr_pick_idx;
      ctr_inc_q   <= inc_q[ctr_pick_idx] && !keep_q[ctr_pick_idx];
      ctr_line_q  <= e_line[ctr_pick_idx];
      ctr_keyid_q <= e_keyid[ctr_pick_idx];
    end
  end

  assign meta.ctr_req_valid = ctr_valid_q;
  assign meta.ctr_req_inc   = ctr_inc_q;
  assign meta.ctr_req_roll  = 1'b0;
  assign meta.ctr_req_line  = ctr_line_q;
  assign meta.ctr_req_keyid = ctr_keyid_q;
  assign meta.ctr_req_entry = META_ENTRY_W'(ctr_idx_q);

  // IV of each counter just answered. The region base is aligned to the region size,
  // so the line index is the low bits of the line number.
  always_comb begin
    index_mask = '0;
    for (int unsigned b = 0; b < INDEX_W; b++) begin
      index_mask[b] = (b < INDEX_LOW_W + 32'(prot_size_sel));
    end
  end

  for (genvar k = 0; k < CH; k++) begin : g_iv
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        c1_valid[k] <= 1'b0;
      end else begin
        c1_valid[k] <= ca_valid[k] && ca_more[k];
      end
    end

    always_ff @(posedge clk) begin
      c1_wr[k]    <= ca_inc[k];
      c1_idx[k]   <= ca_idx[k];
      c1_major[k] <= ca_major[k];
      c1_minor[k] <= ca_minor[k];
      c1_index[k] <= INDEX_W'(e_line[ca_idx[k]]);
    end

    assign c1_item[k] = {
      c1_idx[k], e_keyid[c1_idx[k]], c1_index[k] & index_mask, c1_major[k], c1_minor[k], 4'b0000
    };
  end

  // Pad queues, one per data group requester, and the mask queue. Each entry is in a
  // queue at most once, so a queue as deep as the tracker never overflows.
  sme_trk_lineq2 #(
      .DEPTH(NUM_TRK),
      .WIDTH(PQ_W)
  ) u_prd_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (c1_valid & ~c1_wr),
      .push_data (c1_item),
      .pop       (prd_pop),
      .head_valid(prd_head_valid),
      .head_data (prd_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sme_trk_lineq2 #(
      .DEPTH(NUM_TRK),
      .WIDTH(PQ_W)
  ) u_pwr_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (c1_valid & c1_wr),
      .push_data (c1_item),
      .pop       (pwr_pop),
      .head_valid(pwr_head_valid),
      .head_data (pwr_head),
      // Bounded by the entry count
      /* verilator lint_off PINCONNECTEMPTY */
      .count     ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  sme_trk_lineq2 #(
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

  sme_trk_slots #(
      .NUM_TRK(NUM_TRK)
  ) u_slots (
      .clk    (clk),
      .rst_n  (rst_n),
      .wr_en  (ma_rd_slot),
      .wr_addr(ma_idx),
      .wr_data(ma_slot),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(slot_rd_data)
  );

  // MAC requests, slot writes first because a DRAM write waits on each. A read's slot
  // request leaves with its first counter request, so a cold read waits for one
  // metadata miss instead of two in a row. Taken from the one-hot pick, to keep the
  // index encode and a 128-way mux off the path.
  assign mrd_push[0] = |(ctr_pick_onehot & ~inc_q & ~asked_mac_q);
  assign mrd_push_idx[0] = ctr_pick_idx;

  for (genvar k = 0; k < CH; k++) begin : g_mac_back
    assign mrd_push[k+1] = ma_valid[k] && ma_again[k] && !ma_wr[k];
    assign mrd_push_idx[k+1] = ma_idx[k];
    assign mwr_push[k+1] = ma_valid[k] && ma_again[k] && ma_wr[k];
    assign mwr_push_idx[k+1] = ma_idx[k];
  end

  assign mwr_push[0] = wtag_valid;
  assign mwr_push_idx[0] = wtag_idx;

  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (3),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_mrd_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mrd_push),
      .push_idx  (mrd_push_idx),
      .pop_count (mrd_pop),
      .head      (mrd_head),
      .count     (mrd_count)
  );

  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (3),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_mwr_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(mwr_push),
      .push_idx  (mwr_push_idx),
      .pop_count (mwr_pop),
      .head      (mwr_head),
      .count     (mwr_count)
  );

  // Tag of every write, kept until the write is taken. It is read as the write leaves
  // its queue and stays on the RAM output while the request waits.
  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_TAG_W)
  ) u_wtag (
      .clk    (clk),
      .wr_en  (wtag_valid),
      .wr_addr(wtag_idx),
      .wr_data(wtag),
      .rd_en  (mwr_pop),
      .rd_addr(mwr_head[0]),
      .rd_data(wtag_rd_data)
  );

  // The request then moves to an output register with its line, key ID and tag
  assign out_take = !out_valid_q || meta.mac_req_ready;
  assign out_load = mac_valid_q && out_take;
  assign mac_take = !mac_valid_q || out_take;
  assign mwr_pop  = mac_take && (mwr_count != '0);
  assign mrd_pop  = mac_take && (mwr_count == '0) && (mrd_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      mac_valid_q <= mwr_pop || mrd_pop || (mac_valid_q && !out_take);
      out_valid_q <= out_load || (out_valid_q && !meta.mac_req_ready);
    end
  end

  always_ff @(posedge clk) begin
    if (out_load) begin
      out_write_q <= mac_write_q;
      out_idx_q   <= mac_idx_q;
      out_line_q  <= e_line[mac_idx_q];
      out_tag_q   <= mac_write_q ? wtag_rd_data : '0;
      out_keyid_q <= e_keyid[mac_idx_q];
    end
  end

  always_ff @(posedge clk) begin
    if (mwr_pop) begin
      mac_write_q <= 1'b1;
      mac_idx_q   <= mwr_head[0];
    end else if (mrd_pop) begin
      mac_write_q <= 1'b0;
      mac_idx_q   <= mrd_head[0];
    end
  end

  assign meta.mac_req_valid = out_valid_q;
  assign meta.mac_req_write = out_write_q;
  assign meta.mac_req_line  = out_line_q;
  assign meta.mac_req_tag   = out_tag_q;
  assign meta.mac_req_keyid = out_keyid_q;
  assign meta.mac_req_entry = META_ENTRY_W'(out_idx_q);

  // Dropped writes
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (2),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_drop_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ca_valid & ca_drop),
      .push_idx  (ca_idx),
      .pop_count (drop_take && drop_valid),
      .head      (drop_head),
      .count     (drop_count)
  );

  assign drop_valid = (drop_count != '0);
  assign drop_idx   = drop_head[0];

endmodule
