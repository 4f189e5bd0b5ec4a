// Read side of the tracker, with DRAM read data, XTS decryption, the GCM check, the
// read return buffer and the R beats. An XTS line whose tweaks are already parked, or a
// GCM line whose counter, slot, pads and mask are all in, goes from the DRAM straight
// into the cipher or the hash, and any other XTS or GCM line parks its ciphertext in a
// buffer of its own for a second pass, so the read return buffer sees one write and one
// read per line. Decrypted and checked data have that buffer's write port first, so
// bypass lines and errors that lose the port queue in a small RAM, and a pass starts
// only while that queue has room for every result still in flight. A GCM line reaches
// the read return buffer only with its tag result.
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
    input logic        [NUM_TRK-1:0]            e_gcm,
    input logic        [NUM_TRK-1:0]            g_ready,
    input logic        [NUM_TRK-1:0]            g_zero,
    input logic        [NUM_TRK-1:0]            g_mfail,
    input logic        [NUM_TRK-1:0]            g_derr,
    input logic        [NUM_TRK-1:0]            e_rmw,
    input logic        [NUM_TRK-1:0]            e_has_tw,
    input logic        [NUM_TRK-1:0]            e_last,
    input logic        [NUM_TRK-1:0]            e_err,
    input logic        [NUM_TRK-1:0]            e_reject,
    input sme_keyid_t  [NUM_TRK-1:0]            e_keyid,
    input sme_line_t   [NUM_TRK-1:0]            e_line,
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
    output logic                        gdirect_valid,
    output logic          [  IDX_W-1:0] direct_idx,
    output logic                        rrb_valid,
    output logic          [  IDX_W-1:0] rrb_idx,
    output sme_rrb_kind_e               rrb_kind,
    output logic                        rrb_rmw,
    output logic                        park_valid,
    output logic          [  IDX_W-1:0] park_idx,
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
    input  logic         xts_rd_grant,

    // GCM check
           sme_ghash_if.client                      ghash,
    input  logic               [     SME_TAG_W-1:0] mask_rd_data,
    input  logic               [SME_MAC_SLOT_W-1:0] slot_rd_data,
    output logic                                    derr_valid,
    output logic               [         IDX_W-1:0] derr_idx,

    // Dropped GCM writes
    input  logic             drop_valid,
    input  logic [IDX_W-1:0] drop_idx,
    output logic             drop_take,
    output logic             drop_hold,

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
    output logic             fail_poison,
    output logic             tag_fail_valid,
    output logic [IDX_W-1:0] tag_fail_idx
);

  localparam int unsigned LQ_W = SME_DATA_W + IDX_W + 2;
  localparam int unsigned LQ_CNT_W = $clog2(LQ_DEPTH + 1);
  localparam int unsigned GH_LAT = ghash.LATENCY;
  localparam int unsigned GH_ENTRY_W = ghash.ENTRY_W;
  localparam int unsigned GH_DELAY_W = $clog2(GH_LAT);
  // A hash granted this many cycles after a decryption's grant is seen returns in the
  // same cycle
  localparam int unsigned XTS_AHEAD = SME_AES_LAT - GH_LAT;
  localparam int unsigned GRES_W = SME_DATA_W + 4;
  // Queues behind the cipher and check input registers
  localparam int unsigned PASSQ_DEPTH = 2;
  localparam int unsigned PASSQ_CNT_W = $clog2(PASSQ_DEPTH + 1);
  localparam int unsigned CIRQ_W = IDX_W + 2 * SME_DATA_W;
  localparam int unsigned GIRQ_W = IDX_W + 4 + 2 * SME_TAG_W + 2 * SME_DATA_W;
  // Cycles a dropped write waits for a free buffer write before it takes priority
  localparam int unsigned DROP_WAIT = 16;
  localparam int unsigned WAIT_W = $clog2(DROP_WAIT + 1);

  typedef logic [PASSQ_CNT_W-1:0] passq_count_t;

  // DRAM return, one cycle after arrival
  logic                           r0_valid;
  logic          [     IDX_W-1:0] r0_idx;
  sme_data_t                      r0_data;
  logic                           r0_err;
  logic                           r0_poison;
  logic                           r0_xts;
  logic                           r0_has_tw;
  logic                           r0_gcm;
  logic                           r0_gready;

  // Landing stage
  logic                           r1_valid;
  logic          [     IDX_W-1:0] r1_idx;
  sme_rrb_kind_e                  r1_kind;
  sme_data_t                      r1_data;
  logic                           r1_park;
  sme_data_t                      park_rd_data;

  // Cipher input
  logic                           cir_valid;
  logic                           cir_from_rrb;
  logic          [     IDX_W-1:0] cir_idx;
  sme_data_t                      cir_data;
  logic                           cir_room;
  logic                           cir_load;
  logic          [    CIRQ_W-1:0] cir_line;
  logic                           cirq_push;
  logic                           cirq_valid;
  logic          [    CIRQ_W-1:0] cirq_out;
  passq_count_t                   cirq_count;
  logic                           cir_head_valid;
  logic          [    CIRQ_W-1:0] cir_head;
  logic          [     IDX_W-1:0] cir_head_idx;
  logic          [  LQ_CNT_W-1:0] room_d;
  logic          [  LQ_CNT_W-1:0] room_q;
  logic          [  LQ_CNT_W-1:0] room_early;
  logic          [  LQ_CNT_W-1:0] room_load;
  logic                           room_any_q;
  logic                           credit_ok;

  // GCM check input
  logic                           gir_valid;
  logic                           gir_from_rrb;
  logic          [     IDX_W-1:0] gir_idx;
  sme_data_t                      gir_data;
  logic                           gir_zero;
  logic                           gir_mfail;
  logic                           gir_derr;
  logic                           gir_room;
  logic                           gir_load;
  logic                           gir_go;
  logic                           load_ok;
  sme_data_t                      gir_cipher;
  logic                           gir_slot_bad;
  logic          [    GIRQ_W-1:0] gir_line;
  logic                           girq_push;
  logic                           girq_valid;
  logic          [    GIRQ_W-1:0] girq_out;
  passq_count_t                   girq_count;
  logic                           gir_head_valid;
  logic          [    GIRQ_W-1:0] gir_head;
  logic          [     IDX_W-1:0] gir_head_idx;
  logic          [ XTS_AHEAD-1:0] xts_grants_q;

  // GCM results, delayed to meet their tags
  logic          [GH_DELAY_W-1:0] gd_wr_ptr;
  logic          [GH_DELAY_W-1:0] gd_rd_ptr;
  logic          [    GRES_W-1:0] gd_out;
  logic                           gres_valid;
  logic          [     IDX_W-1:0] gres_idx;
  logic                           gres_fail;
  logic                           gres_log;
  logic                           gres_zero;
  sme_data_t                      gres_data;

  // Second pass of parked lines
  logic                           redo_take;
  logic                           redo_valid;
  logic          [     IDX_W-1:0] redo_idx;
  logic                           redo_any;
  logic                           redo_block;
  logic                           redo_gcm;

  // Landing queue
  logic                           lq_push;
  logic                           lq_pop;
  logic                           lq_head_valid;
  logic          [      LQ_W-1:0] lq_head;
  logic          [  LQ_CNT_W-1:0] lq_count;

  // Dropped writes that have waited too long
  logic          [    WAIT_W-1:0] drop_wait_q;
  logic                           drop_urgent_q;
  logic                           drop_urgent;
  logic                           drop_force;

  // Read return buffer
  logic                           rrb_wr_en;
  logic          [     IDX_W-1:0] rrb_wr_addr;
  sme_data_t                      rrb_wr_data;
  sme_rrb_kind_e                  rrb_wr_kind;
  logic                           rrb_hold;
  logic                           rrb_rd_en;
  logic          [     IDX_W-1:0] rrb_rd_addr;

  // R output
  logic                           rsp_take;
  logic                           rsp_valid;
  logic          [     IDX_W-1:0] rsp_idx;
  logic                           pick_valid;
  logic          [   NUM_TRK-1:0] pick_onehot;
  logic          [     IDX_W-1:0] pick_idx_rsp;
  logic                           out_valid;
  logic                           out_new;
  logic          [     IDX_W-1:0] out_idx;
  logic                           follow_ok;
  logic                           follow_valid;
  logic          [     IDX_W-1:0] follow_idx;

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
    r0_gcm    <= e_gcm[IDX_W'(dram_r_idx)];
    r0_gready <= g_ready[IDX_W'(dram_r_idx)];
  end

  assign fail_valid = r0_valid && r0_err;
  assign fail_idx = r0_idx;
  assign fail_poison = r0_poison;

  assign derr_valid = r0_valid && r0_gcm && r0_err;
  assign derr_idx = r0_idx;

  // Decryption credits. The landing queue plus the decryptions in flight never
  // exceed its depth, so a result that takes the buffer port can always push the
  // landing line it displaces.
  assign room_early = room_q + LQ_CNT_W'(xts_rd_rsp_valid) + LQ_CNT_W'(gres_valid) -
      LQ_CNT_W'(lq_push) + LQ_CNT_W'(lq_pop);
  assign room_load = LQ_CNT_W'(cir_load) + LQ_CNT_W'(gir_load);
  assign room_d = room_early - room_load;

  // The credit check is kept as a flop of its own, because it gates the pad buffer
  // grant and, through it, the write side's pick. It compares the early terms with
  // the late loads instead of testing the sum, which keeps the loads a compare deep.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q     <= LQ_CNT_W'(LQ_DEPTH);
      room_any_q <= 1'b1;
    end else begin
      room_q     <= room_d;
      room_any_q <= (room_early != room_load);
    end
  end

  assign credit_ok = room_any_q && !drop_urgent;

  // A pass starts only while the queue behind its input register has a place for
  // the line now in the register and the new one. The lane and hash grants are
  // combinational in their own units, so we keep them off the picks and the pad
  // buffer address. One place would do if grants came a cycle early.
  assign cir_room = ({1'b0, cirq_count} + (PASSQ_CNT_W + 1)'(cir_valid)) <
      (PASSQ_CNT_W + 1)'(PASSQ_DEPTH);
  assign gir_room = ({1'b0, girq_count} + (PASSQ_CNT_W + 1)'(gir_valid)) <
      (PASSQ_CNT_W + 1)'(PASSQ_DEPTH);
  assign load_ok = cir_room && gir_room;
  assign direct_valid = r0_valid && r0_xts && r0_has_tw && !r0_err && load_ok && credit_ok;
  assign gdirect_valid = r0_valid && r0_gcm && r0_gready && !r0_err && load_ok && credit_ok;
  assign direct_idx = r0_idx;

  // Parked lines wait for the direct path and for the buffers
  assign rrb_hold = out_valid && !r_ready;
  assign redo_take = load_ok && !direct_valid && !gdirect_valid && credit_ok;
  assign redo_block = redo_any && redo_take;

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_redo_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_redo),
      .req_now    (req_redo),
      .attr       (e_gcm),
      .take       (redo_take),
      .pick_valid (redo_valid),
      .pick_onehot(pick_redo),
      .pick_idx   (redo_idx),
      .pick_attr  (redo_gcm),
      .any_q      (redo_any)
  );

  // Cipher input register, valid for the one cycle in which the buffers show its
  // line. A line that is not granted then moves to the queue.
  assign cir_load = direct_valid || (redo_valid && !redo_gcm);
  assign gir_load = gdirect_valid || (redo_valid && redo_gcm);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cir_valid <= 1'b0;
    end else begin
      cir_valid <= cir_load;
    end
  end

  always_ff @(posedge clk) begin
    if (direct_valid) begin
      cir_from_rrb <= 1'b0;
      cir_idx      <= r0_idx;
      cir_data     <= r0_data;
    end else if (redo_valid && !redo_gcm) begin
      cir_from_rrb <= 1'b1;
      cir_idx      <= redo_idx;
    end
  end

  assign cir_line  = {cir_idx, cir_from_rrb ? park_rd_data : cir_data, ptb_rd_data};
  assign cirq_push = cir_valid && (cirq_valid || !xts_rd_ready);

  sme_fifo #(
      .WIDTH(CIRQ_W),
      .DEPTH(PASSQ_DEPTH)
  ) u_cirq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cirq_push),
      // Loads are gated by the queue's room
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (cir_line),
      .out_valid(cirq_valid),
      .out_ready(xts_rd_ready),
      .out_data (cirq_out),
      .count    (cirq_count)
  );

  // Queued lines are older and go first
  assign cir_head_valid = cirq_valid || cir_valid;
  assign cir_head = cirq_valid ? cirq_out : cir_line;
  assign cir_head_idx = cir_head[CIRQ_W-1-:IDX_W];

  assign xts_rd_valid = cir_head_valid;
  assign xts_rd_entry = SME_TRK_IDX_W'(cir_head_idx);
  assign xts_rd_keyid = e_keyid[cir_head_idx];
  assign xts_rd_data = cir_head[SME_DATA_W+:SME_DATA_W];
  assign xts_rd_tweaks = cir_head[SME_DATA_W-1:0];

  assign ptb_rd_en = cir_load || gir_load;
  assign ptb_rd_addr = (direct_valid || gdirect_valid) ? r0_idx : redo_idx;
  assign ptb_free_wr = !direct_valid && !gdirect_valid && !redo_block;

  // GCM check input register. The line's flags are taken at load, when the counter and
  // slot are known to be in. Like the cipher input, it holds a line for one cycle only.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gir_valid <= 1'b0;
    end else begin
      gir_valid <= gir_load;
    end
  end

  always_ff @(posedge clk) begin
    if (gir_load) begin
      gir_from_rrb <= !gdirect_valid;
      gir_idx      <= gdirect_valid ? r0_idx : redo_idx;
      gir_zero     <= g_zero[gdirect_valid?r0_idx : redo_idx];
      gir_mfail    <= g_mfail[gdirect_valid?r0_idx : redo_idx];
      gir_derr     <= g_derr[gdirect_valid?r0_idx : redo_idx];
    end
    if (gdirect_valid) begin
      gir_data <= r0_data;
    end
  end

  assign gir_cipher = gir_from_rrb ? park_rd_data : gir_data;
  assign gir_slot_bad = slot_rd_data[SME_MAC_RSVD_BIT] ||
      (slot_rd_data[SME_MAC_KEYID_LSB+:SME_KEYID_W] != e_keyid[gir_idx]);

  // A hash result must not meet a decryption result at the buffer's write port
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      xts_grants_q <= '0;
    end else begin
      xts_grants_q <= {xts_grants_q[XTS_AHEAD-2:0], xts_rd_grant};
    end
  end

  assign gir_line = {
    gir_idx,
    gir_zero,
    gir_mfail,
    gir_derr,
    gir_slot_bad,
    mask_rd_data,
    slot_rd_data[SME_TAG_W-1:0],
    gir_cipher,
    gir_cipher ^ ptb_rd_data
  };
  assign girq_push = gir_valid && (girq_valid || !gir_go);

  sme_fifo #(
      .WIDTH(GIRQ_W),
      .DEPTH(PASSQ_DEPTH)
  ) u_girq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (girq_push),
      // Loads are gated by the queue's room
      /* verilator lint_off PINCONNECTEMPTY */
      .in_ready (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data  (gir_line),
      .out_valid(girq_valid),
      .out_ready(gir_go),
      .out_data (girq_out),
      .count    (girq_count)
  );

  assign gir_head_valid = girq_valid || gir_valid;
  assign gir_head = girq_valid ? girq_out : gir_line;
  assign gir_head_idx = gir_head[GIRQ_W-1-:IDX_W];

  assign ghash.req_valid = gir_head_valid && !xts_grants_q[XTS_AHEAD-1];
  assign ghash.req_meta = 1'b0;
  assign ghash.req_keyid = e_keyid[gir_head_idx];
  assign ghash.req_internal = 1'b0;
  assign ghash.req_line = e_line[gir_head_idx];
  assign ghash.req_data = gir_head[SME_DATA_W+:SME_DATA_W];
  assign ghash.req_mask = gir_head[2*SME_DATA_W+SME_TAG_W+:SME_TAG_W];
  assign ghash.req_expect = gir_head[2*SME_DATA_W+:SME_TAG_W];
  assign ghash.req_entry = GH_ENTRY_W'(gir_head_idx);
  assign gir_go = ghash.req_valid && ghash.req_ready;

  // Plaintext and flags wait in a delay ring as deep as the hash
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gd_wr_ptr <= '0;
    end else if (gd_wr_ptr == GH_DELAY_W'(GH_LAT - 1)) begin
      gd_wr_ptr <= '0;
    end else begin
      gd_wr_ptr <= gd_wr_ptr + 1'b1;
    end
  end

  assign gd_rd_ptr = (gd_wr_ptr == GH_DELAY_W'(GH_LAT - 1)) ? '0 : gd_wr_ptr + 1'b1;

  sme_ram_1r1w #(
      .DEPTH(GH_LAT),
      .WIDTH(GRES_W)
  ) u_gcm_delay (
      .clk    (clk),
      .wr_en  (gir_go),
      .wr_addr(gd_wr_ptr),
      .wr_data({gir_head[GIRQ_W-IDX_W-1-:4], gir_head[SME_DATA_W-1:0]}),
      .rd_en  (1'b1),
      .rd_addr(gd_rd_ptr),
      .rd_data(gd_out)
  );

  // Tag result. Only the tag failure is logged here, because the metadata side logs its
  // own failures and controller errors were reported on arrival.
  assign gres_valid = ghash.rsp_valid;
  assign gres_idx = IDX_W'(ghash.rsp_entry);
  assign gres_zero = gd_out[GRES_W-1];
  assign gres_log = !gd_out[GRES_W-1] && !gd_out[GRES_W-2] && !gd_out[GRES_W-3] &&
      (gd_out[GRES_W-4] || !ghash.rsp_match);
  assign gres_fail = gd_out[GRES_W-2] || gd_out[GRES_W-3] || gres_log;
  assign gres_data = (gres_fail || gres_zero) ? '0 : gd_out[SME_DATA_W-1:0];

  // A tag failure keeps its entry until the log has taken its record
  assign tag_fail_valid = gres_valid && gres_log;
  assign tag_fail_idx = gres_idx;

  // Landing stage
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
    end else begin
      r1_valid <= r0_valid && !direct_valid && !gdirect_valid;
    end
  end

  always_ff @(posedge clk) begin
    r1_idx  <= r0_idx;
    r1_data <= r0_data;
    // A GCM line parks even after a controller error, because its entry may still
    // wait for its counter; the check pass then fails it.
    if (r0_err && !r0_gcm) begin
      r1_kind <= SME_RRB_ERR;
    end else begin
      r1_kind <= (r0_xts || r0_gcm) ? SME_RRB_PARK : SME_RRB_DATA;
    end
  end

  // A dropped write normally takes the event of a cycle without a buffer write. After
  // DROP_WAIT cycles it stops new passes, and takes the first cycle without a pass
  // result, pushing that cycle's landing line into the queue. If the queue is full, new
  // DRAM reads are held too, so the landing stream ends and the queue drains.
  // The wait count only reaches DROP_WAIT while the dropped write is still there, since
  // nothing else takes it out of its queue, so the urgent flag needs no look at the queue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_wait_q   <= '0;
      drop_urgent_q <= 1'b0;
    end else if (!drop_valid || drop_take) begin
      drop_wait_q   <= '0;
      drop_urgent_q <= 1'b0;
    end else if (!drop_urgent) begin
      drop_wait_q   <= drop_wait_q + 1'b1;
      drop_urgent_q <= (drop_wait_q == WAIT_W'(DROP_WAIT - 1));
    end
  end

  assign drop_urgent = drop_urgent_q;
  assign drop_force = drop_urgent && !xts_rd_rsp_valid && !gres_valid && (room_any_q || !r1_valid);
  assign drop_hold = drop_urgent && !room_any_q;

  // Buffer write port, decrypted data first
  assign lq_pop = !xts_rd_rsp_valid && !gres_valid && lq_head_valid && !drop_force;
  assign r1_park = r1_valid && (r1_kind == SME_RRB_PARK);
  assign lq_push = r1_valid && !r1_park &&
      (xts_rd_rsp_valid || gres_valid || lq_head_valid || drop_force);

  // Parked ciphertext, read back by the second pass
  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_DATA_W)
  ) u_park (
      .clk    (clk),
      .wr_en  (r1_park),
      .wr_addr(r1_idx),
      .wr_data(r1_data),
      .rd_en  (redo_valid),
      .rd_addr(redo_idx),
      .rd_data(park_rd_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      park_valid <= 1'b0;
    end else begin
      park_valid <= r1_park;
    end
  end

  always_ff @(posedge clk) begin
    park_idx <= r1_idx;
  end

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
    end else if (gres_valid) begin
      rrb_wr_addr = gres_idx;
      rrb_wr_data = gres_data;
      rrb_wr_kind = gres_fail ? SME_RRB_ERR : SME_RRB_PLAIN;
    end else if (drop_force) begin
      rrb_wr_en = 1'b0;
    end else if (lq_head_valid) begin
      rrb_wr_addr = lq_head[SME_DATA_W+:IDX_W];
      rrb_wr_data = lq_head[SME_DATA_W-1:0];
      rrb_wr_kind = sme_rrb_kind_e'(lq_head[SME_DATA_W+IDX_W+:2]);
    end else if (!r1_valid || r1_park) begin
      rrb_wr_en = 1'b0;
    end
  end

  // A dropped write fails like the read of a partial write
  assign drop_take = drop_valid && !rrb_wr_en;

  // Entries see the write one cycle later, which keeps the lookup off their paths
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rrb_valid <= 1'b0;
    end else begin
      rrb_valid <= rrb_wr_en || drop_take;
    end
  end

  always_ff @(posedge clk) begin
    if (drop_take) begin
      rrb_idx  <= drop_idx;
      rrb_kind <= SME_RRB_ERR;
      rrb_rmw  <= 1'b1;
    end else begin
      rrb_idx  <= rrb_wr_addr;
      rrb_kind <= rrb_wr_kind;
      rrb_rmw  <= e_rmw[rrb_wr_addr];
    end
  end

  // Buffer read port, the write side's merge first and R last
  assign rrb_free_wr = !rrb_hold;
  assign rsp_take    = !rrb_hold && !rmw_block;

  always_comb begin
    rrb_rd_en   = 1'b1;
    rrb_rd_addr = rsp_idx;
    if (rrb_rd_en_wr) begin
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
