// Assertions on the slave port, bound into every sme_axi_in
module sme_axi_in_chk
  import sme_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128
) (
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic                    arvalid,
    input logic                    arready,
    input logic [   SME_LEN_W-1:0] arlen,
    input logic [ SME_KEYID_W-1:0] aruser,
    input logic                    awvalid,
    input logic                    awready,
    input logic [   SME_LEN_W-1:0] awlen,
    input logic [ SME_KEYID_W-1:0] awuser,
    input logic                    wvalid,
    input logic                    wready,
    input logic                    wlast,
    input logic                    rvalid,
    input logic                    rready,
    input logic [SME_AXI_ID_W-1:0] rid,
    input logic [  SME_DATA_W-1:0] rdata,
    input logic [  SME_RESP_W-1:0] rresp,
    input logic                    rlast,
    input logic                    ruser,
    input logic                    bvalid,
    input logic                    bready,
    input logic [SME_AXI_ID_W-1:0] bid,
    input logic [  SME_RESP_W-1:0] bresp,

    input logic       hold_valid,
    input sme_keyid_t hold_keyid,
    input logic       in_busy,
    input logic       ar_room,
    input logic       aw_room,
    input logic       w_head,
    input logic       w_room,

    input logic        rd_valid,
    input logic        rd_ready,
    input sme_rd_req_t rd_req,
    input logic        wr_valid,
    input logic        wr_ready,
    input sme_wr_req_t wr_req,

    input logic        rsp_r_valid,
    input logic        rsp_r_ready,
    input sme_axi_id_t rsp_r_id,
    input sme_data_t   rsp_r_data,
    input sme_resp_e   rsp_r_resp,
    input logic        rsp_r_last,
    input logic        rsp_r_poison,
    input logic        rsp_b_valid,
    input logic        rsp_b_ready,
    input sme_axi_id_t rsp_b_id,
    input sme_resp_e   rsp_b_resp,

    input logic           log_valid,
    input sme_log_class_e log_class,
    input sme_line_t      log_line,
    input sme_keyid_t     log_keyid
);

  localparam int unsigned R_BEAT_W = SME_AXI_ID_W + SME_DATA_W + SME_RESP_W + 2;
  localparam int unsigned B_BEAT_W = SME_AXI_ID_W + SME_RESP_W;
  localparam int unsigned LOG_ENTRY_W = SME_LINE_W + SME_KEYID_W;

  logic                          ar_take;
  logic                          aw_take;
  logic                          w_take;
  logic                          rd_take;
  logic                          wr_take;

  // Lines still owed per burst, oldest first
  int unsigned                   rd_owed            [           $];

  // W beats accepted before each pending AR, and W beats seen so far
  int unsigned                   rd_writes_before   [           $];
  int unsigned                   w_accepted;
  int unsigned                   w_handed;
  int unsigned                   rd_writes_needed;
  int unsigned                   beat_owed          [           $];
  int unsigned                   wr_owed            [           $];
  logic                          wr_in_burst;
  logic                          beats_dropping;
  logic                          beat_last;
  logic                          beat_bad;

  // Per W beat, oldest first: the drop it must carry and whether it opens a log entry
  logic                          beat_drop          [           $];
  logic                          beat_logs          [           $];
  logic        [LOG_ENTRY_W-1:0] logged             [           $];
  logic                          log_allowed;

  // Lines taken and not yet handed over, per key ID, and those of them taken while their
  // key ID was held, which wait until the hold ends
  int unsigned                   key_pending        [SME_MAX_KEYS];
  int unsigned                   key_waiting        [SME_MAX_KEYS];

  logic        [   R_BEAT_W-1:0] r_beats            [           $];
  logic        [   B_BEAT_W-1:0] b_beats            [           $];

  // Heads of the bookkeeping queues
  logic                          rd_known;
  logic                          rd_last_expected;
  logic                          beat_known;
  logic                          wr_known;
  logic                          wr_last_expected;
  logic                          wr_drop_expected;
  logic                          wr_logs;
  logic        [LOG_ENTRY_W-1:0] log_entry_expected;
  logic                          r_known;
  logic        [   R_BEAT_W-1:0] r_expected;
  logic                          b_known;
  logic        [   B_BEAT_W-1:0] b_expected;
  logic                          hold_pending;

  logic                          rd_stalled;
  logic                          wr_stalled;
  logic                          r_stalled;
  logic                          b_stalled;
  sme_rd_req_t                   rd_held;
  sme_wr_req_t                   wr_held;
  logic        [   R_BEAT_W-1:0] r_held;
  logic        [   B_BEAT_W-1:0] b_held;

  assign ar_take = arvalid && arready;
  assign aw_take = awvalid && awready;
  assign w_take  = wvalid && wready;
  assign rd_take = rd_valid && rd_ready;
  assign wr_take = wr_valid && wr_ready;

  always_comb begin
    rd_known = (rd_owed.size() != 0);
    rd_last_expected = rd_known && (rd_owed[0] == 1);
    rd_writes_needed = (rd_writes_before.size() != 0) ? rd_writes_before[0] : 0;
    beat_known = (beat_owed.size() != 0);
    beat_last = beat_known && (beat_owed[0] == 1);
    beat_bad = (wlast != beat_last);
    wr_known = (wr_owed.size() != 0) && (beat_drop.size() != 0);
    wr_last_expected = wr_known && (wr_owed[0] == 1);
    wr_drop_expected = wr_known && beat_drop[0];
    wr_logs = wr_known && beat_logs[0];
    log_entry_expected = (logged.size() != 0) ? logged[0] : {log_line, log_keyid};
    r_known = (r_beats.size() != 0);
    r_expected = r_known ? r_beats[0] : '0;
    b_known = (b_beats.size() != 0);
    b_expected = b_known ? b_beats[0] : '0;
    hold_pending = (key_pending[hold_keyid] != key_waiting[hold_keyid]);
  end

  // Outputs waiting for ready, one cycle back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_stalled <= 1'b0;
      wr_stalled <= 1'b0;
      r_stalled  <= 1'b0;
      b_stalled  <= 1'b0;
    end else begin
      rd_stalled <= rd_valid && !rd_ready;
      wr_stalled <= wr_valid && !wr_ready;
      r_stalled  <= rvalid && !rready;
      b_stalled  <= bvalid && !bready;
    end
  end

  always_ff @(posedge clk) begin
    rd_held <= rd_req;
    wr_held <= wr_req;
    r_held  <= {rid, rdata, rresp, rlast, ruser};
    b_held  <= {bid, bresp};
  end

  // Reference bookkeeping. Queue heads are updated in place, like push and pop, and are
  // read only through the signals above.
  // verilator lint_off BLKSEQ
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_owed.delete();
      rd_writes_before.delete();
      w_accepted <= 0;
      w_handed   <= 0;
      beat_owed.delete();
      wr_owed.delete();
      beat_drop.delete();
      beat_logs.delete();
      logged.delete();
      r_beats.delete();
      b_beats.delete();
      wr_in_burst <= 1'b0;
      beats_dropping <= 1'b0;
      log_allowed <= 1'b0;
      for (int key = 0; key < SME_MAX_KEYS; key++) begin
        key_pending[key] <= 0;
        key_waiting[key] <= 0;
      end
    end else begin
      log_allowed <= w_take && beat_known && beat_bad && !beats_dropping;

      w_accepted <= w_accepted + (w_take ? 1 : 0);
      w_handed <= w_handed + (wr_take ? 1 : 0);

      if (ar_take) begin
        rd_owed.push_back(int'(arlen) + 1);
        rd_writes_before.push_back(w_accepted);
      end
      if (rd_take && rd_known) begin
        if (rd_last_expected) begin
          void'(rd_owed.pop_front());
          void'(rd_writes_before.pop_front());
        end else begin
          rd_owed[0] = rd_owed[0] - 1;
        end
      end

      if (aw_take) begin
        beat_owed.push_back(int'(awlen) + 1);
        wr_owed.push_back(int'(awlen) + 1);
      end
      if (w_take && beat_known) begin
        beat_drop.push_back(beats_dropping || beat_bad);
        beat_logs.push_back(beat_bad && !beats_dropping);
        beats_dropping <= !beat_last && (beats_dropping || beat_bad);
        if (beat_last) begin
          void'(beat_owed.pop_front());
        end else begin
          beat_owed[0] = beat_owed[0] - 1;
        end
      end

      if (wr_take && wr_known) begin
        wr_in_burst <= !wr_last_expected;
        if (wr_last_expected) begin
          void'(wr_owed.pop_front());
        end else begin
          wr_owed[0] = wr_owed[0] - 1;
        end
        void'(beat_drop.pop_front());
        void'(beat_logs.pop_front());
      end

      // A log entry and its dropped line may meet in one cycle. Refused bursts log nothing.
      if (wr_take && wr_logs && !wr_req.reject && (logged.size() != 0)) begin
        void'(logged.pop_front());
        if (log_valid) begin
          logged.push_back({log_line, log_keyid});
        end
      end else if (log_valid && !(wr_take && wr_logs && !wr_req.reject)) begin
        logged.push_back({log_line, log_keyid});
      end

      for (int key = 0; key < SME_MAX_KEYS; key++) begin
        key_pending[key] <= key_pending[key]
            + ((ar_take && (int'(aruser) == key)) ? int'(arlen) + 1 : 0)
            + ((aw_take && (int'(awuser) == key)) ? int'(awlen) + 1 : 0)
            - ((rd_take && (int'(rd_req.keyid) == key)) ? 1 : 0)
            - ((wr_take && (int'(wr_req.keyid) == key)) ? 1 : 0);
        if (hold_valid && (int'(hold_keyid) == key)) begin
          key_waiting[key] <= key_waiting[key]
              + ((ar_take && (int'(aruser) == key)) ? int'(arlen) + 1 : 0)
              + ((aw_take && (int'(awuser) == key)) ? int'(awlen) + 1 : 0);
        end else begin
          key_waiting[key] <= 0;
        end
      end

      if (rsp_r_valid && rsp_r_ready) begin
        r_beats.push_back({rsp_r_id, rsp_r_data, rsp_r_resp, rsp_r_last, rsp_r_poison});
      end
      if (rvalid && rready && r_known) begin
        void'(r_beats.pop_front());
      end
      if (rsp_b_valid && rsp_b_ready) begin
        b_beats.push_back({rsp_b_id, rsp_b_resp});
      end
      if (bvalid && bready && b_known) begin
        void'(b_beats.pop_front());
      end
    end
  end
  // verilator lint_on BLKSEQ

  // Ports stay closed until the engine runs
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !arready && !awready && !wready);
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !rsp_r_ready && !rsp_b_ready);

  // Address ready follows the input register's room and run, never an input
  assert property (@(posedge clk) disable iff (!rst_n) arready == (run && ar_room));
  assert property (@(posedge clk) disable iff (!rst_n) awready == (run && aw_room));

  // W ready is a flop, and still open exactly while a burst is at the head and the W slice
  // has room
  assert property (@(posedge clk) disable iff (!rst_n) wready == (run && w_head && w_room));

  // Key update hold and drain. Lines of bursts taken under the hold are not handed over
  // while it lasts.
  // in_busy is registered, so it shows the state of the clock before
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && $past(
      hold_valid && hold_pending
  ) |-> in_busy);
  assert property (@(posedge clk) disable iff (!rst_n) hold_valid && $past(
      hold_valid
  ) && !in_busy |-> !(rd_valid && (rd_req.keyid == hold_keyid)) &&
      !(wr_valid && (wr_req.keyid == hold_keyid)));
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_valid && ((rd_take && (rd_req.keyid == hold_keyid))
      || (wr_take && (wr_req.keyid == hold_keyid))) |-> hold_pending);
  cover property (@(posedge clk) disable iff (!rst_n) ar_take && hold_valid && (aruser == hold_keyid));
  cover property (@(posedge clk) disable iff (!rst_n) aw_take && hold_valid && (awuser == hold_keyid));

  // Handshakes hold their payload
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_stalled |-> rd_valid && rd_req == rd_held);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_stalled |-> wr_valid && wr_req == wr_held);
  assert property (@(posedge clk) disable iff (!rst_n)
      r_stalled |-> rvalid && {rid, rdata, rresp, rlast, ruser} == r_held);
  assert property (@(posedge clk) disable iff (!rst_n)
      b_stalled |-> bvalid && {bid, bresp} == b_held);

  // Key IDs beyond the table are always refused
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && (int'(rd_req.keyid) >= NUM_KEYS) |-> rd_req.reject);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && (int'(wr_req.keyid) >= NUM_KEYS) |-> wr_req.reject);

  // A read line enters the tracker no earlier than every W beat accepted before its AR. A
  // write line entering in the same cycle counts as older.
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_known |-> w_handed + (wr_take ? 1 : 0) >= rd_writes_needed);

  // Lines of each burst, in order
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> rd_known);
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && rd_known |-> rd_req.last == rd_last_expected);
  assert property (@(posedge clk) disable iff (!rst_n) w_take |-> beat_known);
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> wr_known);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_known |-> wr_req.last == wr_last_expected && wr_req.first == !wr_in_burst);

  // WLAST check and its log entry
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_known |-> wr_req.drop == wr_drop_expected);
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> log_allowed);
  assert property (@(posedge clk) disable iff (!rst_n) log_valid |-> log_class == SME_LOG_PROTOCOL);
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take && wr_logs && !wr_req.reject |-> (logged.size() != 0 || log_valid)
      && log_entry_expected == {wr_req.line, wr_req.keyid});

  // Responses pass through unchanged and in order
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid |-> r_known && {rid, rdata, rresp, rlast, ruser} == r_expected);
  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid |-> b_known && {bid, bresp} == b_expected);

endmodule

bind sme_axi_in sme_axi_in_chk #(
    .NUM_KEYS(NUM_KEYS)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .run         (run.run),
    .arvalid     (s_axi_arvalid),
    .arready     (s_axi_arready),
    .arlen       (s_axi_arlen),
    .aruser      (s_axi_aruser),
    .awvalid     (s_axi_awvalid),
    .awready     (s_axi_awready),
    .awlen       (s_axi_awlen),
    .awuser      (s_axi_awuser),
    .wvalid      (s_axi_wvalid),
    .wready      (s_axi_wready),
    .wlast       (s_axi_wlast),
    .rvalid      (s_axi_rvalid),
    .rready      (s_axi_rready),
    .rid         (s_axi_rid),
    .rdata       (s_axi_rdata),
    .rresp       (s_axi_rresp),
    .rlast       (s_axi_rlast),
    .ruser       (s_axi_ruser),
    .bvalid      (s_axi_bvalid),
    .bready      (s_axi_bready),
    .bid         (s_axi_bid),
    .bresp       (s_axi_bresp),
    .hold_valid  (keyctl.hold_valid),
    .hold_keyid  (keyctl.hold_keyid),
    .in_busy     (keyctl.in_busy),
    .ar_room     (u_ar_slice.in_ready),
    .aw_room     (u_aw_slice.in_ready),
    .w_head      (wr_cur_valid),
    .w_room      (u_wr_slice.in_ready),
    .rd_valid    (rd_req.valid),
    .rd_ready    (rd_req.ready),
    .rd_req      (rd_req.req),
    .wr_valid    (wr_req.valid),
    .wr_ready    (wr_req.ready),
    .wr_req      (wr_req.req),
    .rsp_r_valid (rsp.r_valid),
    .rsp_r_ready (rsp.r_ready),
    .rsp_r_id    (rsp.r_id),
    .rsp_r_data  (rsp.r_data),
    .rsp_r_resp  (rsp.r_resp),
    .rsp_r_last  (rsp.r_last),
    .rsp_r_poison(rsp.r_poison),
    .rsp_b_valid (rsp.b_valid),
    .rsp_b_ready (rsp.b_ready),
    .rsp_b_id    (rsp.b_id),
    .rsp_b_resp  (rsp.b_resp),
    .log_valid   (log.valid),
    .log_class   (log.log_class),
    .log_line    (log.line),
    .log_keyid   (log.keyid)
);
