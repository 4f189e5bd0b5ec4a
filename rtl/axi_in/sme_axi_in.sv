// Cache-side AXI4 slave. Each AR or AW is classified for shape and area in its handshake
// cycle, waits in a two-entry input register (longer while its key ID is being updated),
// takes its key ID's mode and is cut into one line request per clock. W beats are taken only
// for the write burst at the head of the AW queue, so every beat becomes one write line.
// Responses come back through register slices.
module sme_axi_in
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128
) (
    input logic clk,
    input logic rst_n,

    input  logic [SME_AXI_ID_W-1:0] s_axi_awid,
    input  logic [  SME_ADDR_W-1:0] s_axi_awaddr,
    input  logic [   SME_LEN_W-1:0] s_axi_awlen,
    input  logic [  SME_SIZE_W-1:0] s_axi_awsize,
    input  logic [ SME_BURST_W-1:0] s_axi_awburst,
    input  logic                    s_axi_awlock,
    input  logic [ SME_KEYID_W-1:0] s_axi_awuser,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  SME_DATA_W-1:0] s_axi_wdata,
    input  logic [  SME_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wuser,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [SME_AXI_ID_W-1:0] s_axi_bid,
    output logic [  SME_RESP_W-1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [SME_AXI_ID_W-1:0] s_axi_arid,
    input  logic [  SME_ADDR_W-1:0] s_axi_araddr,
    input  logic [   SME_LEN_W-1:0] s_axi_arlen,
    input  logic [  SME_SIZE_W-1:0] s_axi_arsize,
    input  logic [ SME_BURST_W-1:0] s_axi_arburst,
    input  logic                    s_axi_arlock,
    input  logic [ SME_KEYID_W-1:0] s_axi_aruser,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [SME_AXI_ID_W-1:0] s_axi_rid,
    output logic [  SME_DATA_W-1:0] s_axi_rdata,
    output logic [  SME_RESP_W-1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_ruser,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    sme_run_if.dst     run,
    sme_cfg_if.dst     cfg,
    sme_keyctl_if.axin keyctl,
    sme_rd_req_if.src  rd_req,
    sme_wr_req_if.src  wr_req,
    sme_rsp_if.dst     rsp,
    sme_log_if.src     log,
    sme_stat_if.port   stat
);

  localparam int unsigned KEY_IDX_W = (NUM_KEYS > 1) ? $clog2(NUM_KEYS) : 1;

  // Read address
  logic              ar_in_held;
  logic              ar_in_valid;
  logic              ar_in_ready;
  sme_axi_in_addr_t  ar_decoded;
  logic              ar_head_valid;
  logic              ar_head_held;
  logic              ar_head_ready;
  sme_axi_in_addr_t  ar_head;
  logic              ar_spare_valid;
  logic              ar_spare_held;
  logic              ar_burst_valid;
  logic              ar_key_exists;
  sme_mode_e         ar_mode;
  sme_axi_in_burst_t ar_burst;

  // Read lines
  logic              rd_cur_valid;
  logic              rd_cur_last;
  logic              rd_advance;
  logic              rd_line_valid;
  logic              rd_line_ready;
  sme_rd_req_t       rd_line;
  logic              rd_spare_valid;
  logic              rd_handed;
  sme_keyid_t        rd_handed_keyid;
  sme_ar_seq_t       ar_count;
  sme_ar_seq_t       rd_cur_seq;
  logic              rd_write_older;
  logic              wr_head_older;
  logic              wr_spare_older;

  // Write address
  logic              aw_in_held;
  logic              aw_in_valid;
  logic              aw_in_ready;
  sme_axi_in_addr_t  aw_decoded;
  logic              aw_head_valid;
  logic              aw_head_held;
  logic              aw_head_ready;
  sme_axi_in_addr_t  aw_head;
  logic              aw_spare_valid;
  logic              aw_spare_held;
  logic              aw_burst_valid;
  logic              aw_key_exists;
  sme_mode_e         aw_mode;
  sme_axi_in_burst_t aw_burst;

  // Write lines
  logic              wr_cur_valid;
  logic              wr_cur_first;
  logic              wr_cur_last;
  logic              wr_beat;
  logic              wr_cur_next;
  logic              wr_slice_free;
  logic              wr_slice_next;
  logic              wr_ready_q;
  logic              wr_line_valid;
  logic              wr_line_ready;
  sme_wr_req_t       wr_line;
  sme_axi_in_w_t     wr_entry;
  sme_axi_in_w_t     wr_head;
  logic              wr_spare_valid;
  logic              wr_handed;
  sme_keyid_t        wr_handed_keyid;
  logic              wlast_error;
  logic              wr_dropping;

  // Responses
  logic              r_in_valid;
  logic              r_in_ready;
  sme_axi_in_r_t     r_in;
  sme_axi_in_r_t     r_out;
  logic              b_in_valid;
  logic              b_in_ready;
  logic              in_busy_now;
  logic              in_busy_q;
  sme_axi_in_b_t     b_in;
  sme_axi_in_b_t     b_out;

  // Slice spares are read only for their key IDs, and the split state only in part
  // verilator lint_off UNUSEDSIGNAL
  sme_axi_in_addr_t  ar_spare;
  sme_axi_in_burst_t rd_cur;
  logic              rd_cur_first;
  sme_rd_req_t       rd_spare;
  sme_axi_in_addr_t  aw_spare;
  sme_axi_in_burst_t wr_cur;
  sme_axi_in_w_t     wr_spare;
  logic              r_spare_valid;
  sme_axi_in_r_t     r_spare;
  logic              b_spare_valid;
  sme_axi_in_b_t     b_spare;
  // verilator lint_on UNUSEDSIGNAL

  // Read address acceptance
  assign ar_in_held    = keyctl.hold_valid && (s_axi_aruser == keyctl.hold_keyid);
  assign ar_in_valid   = s_axi_arvalid && run.run;
  assign s_axi_arready = rst_n && ar_in_ready;

  sme_axi_in_decode u_ar_decode (
      .id     (s_axi_arid),
      .addr   (s_axi_araddr),
      .len    (s_axi_arlen),
      .size   (s_axi_arsize),
      .burst  (s_axi_arburst),
      .lock   (s_axi_arlock),
      .keyid  (s_axi_aruser),
      .cfg    (cfg.cfg),
      .decoded(ar_decoded)
  );

  sme_axi_in_areg u_ar_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (run.run),
      .in_valid   (ar_in_valid),
      .in_ready   (ar_in_ready),
      .in_data    (ar_decoded),
      .in_held    (ar_in_held),
      .hold_valid (keyctl.hold_valid),
      .hold_keyid (keyctl.hold_keyid),
      .out_valid  (ar_burst_valid),
      .out_ready  (ar_head_ready),
      .out_data   (ar_head),
      .head_valid (ar_head_valid),
      .head_held  (ar_head_held),
      .spare_valid(ar_spare_valid),
      .spare_data (ar_spare),
      .spare_held (ar_spare_held)
  );

  // Write address acceptance
  assign aw_in_held    = keyctl.hold_valid && (s_axi_awuser == keyctl.hold_keyid);
  assign aw_in_valid   = s_axi_awvalid && run.run;
  assign s_axi_awready = rst_n && aw_in_ready;

  sme_axi_in_decode u_aw_decode (
      .id     (s_axi_awid),
      .addr   (s_axi_awaddr),
      .len    (s_axi_awlen),
      .size   (s_axi_awsize),
      .burst  (s_axi_awburst),
      .lock   (s_axi_awlock),
      .keyid  (s_axi_awuser),
      .cfg    (cfg.cfg),
      .decoded(aw_decoded)
  );

  sme_axi_in_areg u_aw_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (run.run),
      .in_valid   (aw_in_valid),
      .in_ready   (aw_in_ready),
      .in_data    (aw_decoded),
      .in_held    (aw_in_held),
      .hold_valid (keyctl.hold_valid),
      .hold_keyid (keyctl.hold_keyid),
      .out_valid  (aw_burst_valid),
      .out_ready  (aw_head_ready),
      .out_data   (aw_head),
      .head_valid (aw_head_valid),
      .head_held  (aw_head_held),
      .spare_valid(aw_spare_valid),
      .spare_data (aw_spare),
      .spare_held (aw_spare_held)
  );

  // Mode lookup. The mode cannot change while an accepted burst of that key ID is here,
  // because in_busy covers every accepted burst.
  if (NUM_KEYS < SME_MAX_KEYS) begin : g_key_range
    assign ar_key_exists = (ar_head.keyid < SME_KEYID_W'(NUM_KEYS));
    assign aw_key_exists = (aw_head.keyid < SME_KEYID_W'(NUM_KEYS));
  end else begin : g_key_full
    assign ar_key_exists = 1'b1;
    assign aw_key_exists = 1'b1;
  end

  assign ar_mode = ar_key_exists ? keyctl.mode[ar_head.keyid[KEY_IDX_W-1:0]] : SME_MODE_OFF;
  assign aw_mode = aw_key_exists ? keyctl.mode[aw_head.keyid[KEY_IDX_W-1:0]] : SME_MODE_OFF;

  sme_axi_in_check u_ar_check (
      .decoded(ar_head),
      .mode   (ar_mode),
      .burst  (ar_burst)
  );

  sme_axi_in_check u_aw_check (
      .decoded(aw_head),
      .mode   (aw_mode),
      .burst  (aw_burst)
  );

  // Read lines, one per clock. A read waits in the split until every W beat accepted up to
  // its AR cycle has gone to the tracker, because the tracker may take reads while it holds
  // writes back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_count   <= '0;
      rd_cur_seq <= '1;
    end else begin
      if (s_axi_arvalid && s_axi_arready) begin
        ar_count <= ar_count + 1'b1;
      end
      if (ar_burst_valid && ar_head_ready) begin
        rd_cur_seq <= rd_cur_seq + 1'b1;
      end
    end
  end

  assign wr_head_older = sme_axi_in_seq_not_after(wr_head.ar_seq, rd_cur_seq);
  assign wr_spare_older = sme_axi_in_seq_not_after(wr_spare.ar_seq, rd_cur_seq);
  assign rd_write_older = (wr_req.valid && wr_head_older) || (wr_spare_valid && wr_spare_older);

  assign rd_line_valid = rd_cur_valid && !rd_write_older;
  assign rd_advance = rd_line_valid && rd_line_ready;

  sme_axi_in_split u_rd_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(ar_burst_valid),
      .burst_ready(ar_head_ready),
      .burst      (ar_burst),
      .advance    (rd_advance),
      .cur_valid  (rd_cur_valid),
      .cur        (rd_cur),
      .cur_first  (rd_cur_first),
      .cur_last   (rd_cur_last)
  );

  always_comb begin
    rd_line.line   = rd_cur.line;
    rd_line.keyid  = rd_cur.keyid;
    rd_line.mode   = rd_cur.mode;
    rd_line.axi_id = rd_cur.id;
    rd_line.last   = rd_cur_last;
    rd_line.reject = rd_cur.reject;
  end

  sme_axi_in_skid #(
      .ENTRY_T(sme_rd_req_t)
  ) u_rd_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .in_valid   (rd_line_valid),
      .in_ready   (rd_line_ready),
      .in_data    (rd_line),
      .out_valid  (rd_req.valid),
      .out_ready  (rd_req.ready),
      .out_data   (rd_req.req),
      .spare_valid(rd_spare_valid),
      .spare_data (rd_spare)
  );

  // Write beats, only for the burst whose AW is at the head. WREADY is a flop loaded with
  // what the head burst and the W slice will allow in the next clock: a burst in the split
  // and room in the slice, both taken from their next state.
  assign wr_cur_next   = aw_head_ready ? aw_burst_valid : wr_cur_valid;
  assign wr_slice_free = !wr_req.valid || wr_req.ready;
  assign wr_slice_next = wr_slice_free || (!wr_spare_valid && !(wr_line_valid && wr_line_ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ready_q <= 1'b0;
    end else begin
      wr_ready_q <= run.run && wr_cur_next && wr_slice_next;
    end
  end

  assign s_axi_wready  = rst_n && wr_ready_q;
  assign wr_line_valid = s_axi_wvalid && run.run && wr_cur_valid;
  assign wr_beat       = s_axi_wvalid && s_axi_wready;

  sme_axi_in_split u_wr_split (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_valid(aw_burst_valid),
      .burst_ready(aw_head_ready),
      .burst      (aw_burst),
      .advance    (wr_beat),
      .cur_valid  (wr_cur_valid),
      .cur        (wr_cur),
      .cur_first  (wr_cur_first),
      .cur_last   (wr_cur_last)
  );

  // WLAST check. Beats are counted by AWLEN, so from the first disagreeing beat to the end
  // of the burst every line is dropped.
  assign wlast_error = (s_axi_wlast != wr_cur_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_dropping <= 1'b0;
    end else if (wr_beat) begin
      wr_dropping <= !wr_cur_last && (wr_dropping || wlast_error);
    end
  end

  always_comb begin
    wr_line.line   = wr_cur.line;
    wr_line.keyid  = wr_cur.keyid;
    wr_line.mode   = wr_cur.mode;
    wr_line.axi_id = wr_cur.id;
    wr_line.first  = wr_cur_first;
    wr_line.last   = wr_cur_last;
    wr_line.reject = wr_cur.reject;
    wr_line.drop   = wr_dropping || wlast_error;
    wr_line.poison = s_axi_wuser;
    wr_line.strb   = s_axi_wstrb;
    wr_line.data   = s_axi_wdata;
  end

  assign wr_entry.line   = wr_line;
  assign wr_entry.ar_seq = ar_count;

  sme_axi_in_skid #(
      .ENTRY_T(sme_axi_in_w_t)
  ) u_wr_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .in_valid   (wr_line_valid),
      .in_ready   (wr_line_ready),
      .in_data    (wr_entry),
      .out_valid  (wr_req.valid),
      .out_ready  (wr_req.ready),
      .out_data   (wr_head),
      .spare_valid(wr_spare_valid),
      .spare_data (wr_spare)
  );

  assign wr_req.req = wr_head.line;

  // Protocol log, one entry per burst at its first bad beat. A refused burst is not logged.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log.valid <= 1'b0;
    end else begin
      log.valid <= wr_beat && wlast_error && !wr_dropping && !wr_cur.reject;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_beat) begin
      log.line  <= wr_cur.line;
      log.keyid <= wr_cur.keyid;
    end
  end

  assign log.log_class = SME_LOG_PROTOCOL;

  // Key update drain. Lines handed over in the last cycle still count, so the tracker
  // may take a cycle before its own busy shows them. Bursts taken under the hold are
  // not accepted yet and do not count.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_handed <= 1'b0;
      wr_handed <= 1'b0;
    end else begin
      rd_handed <= rd_req.valid && rd_req.ready;
      wr_handed <= wr_req.valid && wr_req.ready;
    end
  end

  always_ff @(posedge clk) begin
    rd_handed_keyid <= rd_req.req.keyid;
    wr_handed_keyid <= wr_req.req.keyid;
  end

  // The key table samples in_busy only after its settle time, so a registered copy a clock
  // behind is early enough
  assign in_busy_now =
      (ar_head_valid && !ar_head_held && (ar_head.keyid == keyctl.hold_keyid))
      || (ar_spare_valid && !ar_spare_held && (ar_spare.keyid == keyctl.hold_keyid))
      || (rd_cur_valid && (rd_cur.keyid == keyctl.hold_keyid))
      || (rd_req.valid && (rd_req.req.keyid == keyctl.hold_keyid))
      || (rd_spare_valid && (rd_spare.keyid == keyctl.hold_keyid))
      || (rd_handed && (rd_handed_keyid == keyctl.hold_keyid))
      || (aw_head_valid && !aw_head_held && (aw_head.keyid == keyctl.hold_keyid))
      || (aw_spare_valid && !aw_spare_held && (aw_spare.keyid == keyctl.hold_keyid))
      || (wr_cur_valid && (wr_cur.keyid == keyctl.hold_keyid))
      || (wr_req.valid && (wr_req.req.keyid == keyctl.hold_keyid))
      || (wr_spare_valid && (wr_spare.line.keyid == keyctl.hold_keyid))
      || (wr_handed && (wr_handed_keyid == keyctl.hold_keyid));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_busy_q <= 1'b0;
    end else begin
      in_busy_q <= in_busy_now;
    end
  end

  assign keyctl.in_busy = in_busy_q;

  // Read responses
  assign r_in_valid = rsp.r_valid && run.run;
  assign rsp.r_ready = rst_n && r_in_ready;

  always_comb begin
    r_in.id     = rsp.r_id;
    r_in.data   = rsp.r_data;
    r_in.resp   = rsp.r_resp;
    r_in.last   = rsp.r_last;
    r_in.poison = rsp.r_poison;
  end

  sme_axi_in_skid #(
      .ENTRY_T(sme_axi_in_r_t)
  ) u_r_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (run.run),
      .in_valid   (r_in_valid),
      .in_ready   (r_in_ready),
      .in_data    (r_in),
      .out_valid  (s_axi_rvalid),
      .out_ready  (s_axi_rready),
      .out_data   (r_out),
      .spare_valid(r_spare_valid),
      .spare_data (r_spare)
  );

  assign s_axi_rid   = r_out.id;
  assign s_axi_rdata = r_out.data;
  assign s_axi_rresp = r_out.resp;
  assign s_axi_rlast = r_out.last;
  assign s_axi_ruser = r_out.poison;

  // Write responses
  assign b_in_valid  = rsp.b_valid && run.run;
  assign rsp.b_ready = rst_n && b_in_ready;

  always_comb begin
    b_in.id   = rsp.b_id;
    b_in.resp = rsp.b_resp;
  end

  sme_axi_in_skid #(
      .ENTRY_T(sme_axi_in_b_t)
  ) u_b_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (run.run),
      .in_valid   (b_in_valid),
      .in_ready   (b_in_ready),
      .in_data    (b_in),
      .out_valid  (s_axi_bvalid),
      .out_ready  (s_axi_bready),
      .out_data   (b_out),
      .spare_valid(b_spare_valid),
      .spare_data (b_spare)
  );

  assign s_axi_bid   = b_out.id;
  assign s_axi_bresp = b_out.resp;

  // Statistics
  // Statistics pulses, a clock after their handshakes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat.rd_line  <= 1'b0;
      stat.wr_line  <= 1'b0;
      stat.r_poison <= 1'b0;
      stat.r_slverr <= 1'b0;
      stat.b_slverr <= 1'b0;
    end else begin
      stat.rd_line  <= rd_req.valid && rd_req.ready && !rd_req.req.reject;
      stat.wr_line  <= wr_req.valid && wr_req.ready && !wr_req.req.reject && !wr_req.req.drop;
      stat.r_poison <= s_axi_rvalid && s_axi_rready && r_out.poison;
      stat.r_slverr <= s_axi_rvalid && s_axi_rready && (r_out.resp == SME_RESP_SLVERR);
      stat.b_slverr <= s_axi_bvalid && s_axi_bready && (b_out.resp == SME_RESP_SLVERR);
    end
  end

  always_ff @(posedge clk) begin
    stat.rd_mode <= rd_req.req.mode;
    stat.wr_mode <= wr_req.req.mode;
  end

endmodule
