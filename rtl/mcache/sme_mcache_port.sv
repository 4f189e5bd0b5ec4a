// Two clients on the metadata cache's request port, the rekey unit first, then the tracker.
// Each client's requests pass a skid buffer whose ready is a flop, and the winner is loaded
// into the request register that drives the cache, with the client in the top entry bit.
// Responses and answers are registered once and routed by that bit, so a request gains one
// clock on its way in and its answer one clock on its way out.
module sme_mcache_port
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_meta_if.cache trk,
    sme_meta_if.cache rekey,
    sme_meta_if.trk   cache
);

  localparam int unsigned TRK_W = trk.ENTRY_W;
  localparam int unsigned REKEY_W = rekey.ENTRY_W;
  localparam int unsigned ENTRY_W = cache.ENTRY_W;
  localparam int unsigned INDEX_W = ENTRY_W - 1;
  localparam int unsigned CLIENT_W = (TRK_W > REKEY_W) ? TRK_W : REKEY_W;
  localparam int unsigned CTR_W = 2 + SME_LINE_W + SME_KEYID_W + INDEX_W;
  localparam int unsigned MAC_W = 1 + SME_LINE_W + SME_TAG_W + SME_KEYID_W + INDEX_W;

  // Client requests, packed
  logic      [         CTR_W-1:0] ctr_trk_in;
  logic      [         CTR_W-1:0] ctr_rekey_in;
  logic      [         CTR_W-1:0] ctr_trk;
  logic      [         CTR_W-1:0] ctr_rekey;
  logic                           ctr_trk_valid;
  logic                           ctr_rekey_valid;
  logic                           ctr_trk_ready;
  logic                           ctr_rekey_ready;
  logic                           ctr_trk_grant;
  logic                           ctr_rekey_grant;
  logic                           ctr_trk_taken;
  logic                           ctr_rekey_taken;
  logic                           ctr_room;
  logic                           ctr_valid_q;
  logic      [         CTR_W-1:0] ctr_q;
  logic                           ctr_client_q;

  logic      [         MAC_W-1:0] mac_trk_in;
  logic      [         MAC_W-1:0] mac_rekey_in;
  logic      [         MAC_W-1:0] mac_trk;
  logic      [         MAC_W-1:0] mac_rekey;
  logic                           mac_trk_valid;
  logic                           mac_rekey_valid;
  logic                           mac_trk_ready;
  logic                           mac_rekey_ready;
  logic                           mac_trk_grant;
  logic                           mac_rekey_grant;
  logic                           mac_trk_taken;
  logic                           mac_rekey_taken;
  logic                           mac_room;
  logic                           mac_valid_q;
  logic      [         MAC_W-1:0] mac_q;
  logic                           mac_client_q;

  // Registered answers, valid per client
  logic                           ctr_rsp_trk_q;
  logic                           ctr_rsp_rekey_q;
  logic      [      CLIENT_W-1:0] ctr_rsp_entry_q;
  logic      [   SME_MAJOR_W-1:0] ctr_rsp_major_q;
  logic      [   SME_MINOR_W-1:0] ctr_rsp_minor_q;
  logic                           ctr_rsp_overflow_q;
  logic                           ctr_rsp_fail_q;
  sme_data_t                      ctr_rsp_line_q;
  logic                           ctr_rsp_again_q;
  logic                           ctr_ans_trk_q;
  logic                           ctr_ans_rekey_q;
  logic      [      CLIENT_W-1:0] ctr_ans_entry_q;
  logic      [   SME_MAJOR_W-1:0] ctr_ans_major_q;
  logic      [   SME_MINOR_W-1:0] ctr_ans_minor_q;
  logic                           ctr_ans_overflow_q;
  logic                           ctr_ans_fail_q;
  sme_data_t                      ctr_ans_line_q;
  logic                           ctr_ans_again_q;
  logic                           mac_rsp_trk_q;
  logic                           mac_rsp_rekey_q;
  logic      [      CLIENT_W-1:0] mac_rsp_entry_q;
  logic      [SME_MAC_SLOT_W-1:0] mac_rsp_slot_q;
  logic                           mac_rsp_fail_q;
  logic                           mac_rsp_again_q;
  logic                           mac_ans_trk_q;
  logic                           mac_ans_rekey_q;
  logic      [      CLIENT_W-1:0] mac_ans_entry_q;
  logic      [SME_MAC_SLOT_W-1:0] mac_ans_slot_q;
  logic                           mac_ans_fail_q;
  logic                           mac_ans_again_q;

  // ---------------------------------------------------------------------------------
  // Counter requests

  assign ctr_trk_in = {
    trk.ctr_req_inc,
    trk.ctr_req_roll,
    trk.ctr_req_line,
    trk.ctr_req_keyid,
    INDEX_W'(trk.ctr_req_entry)
  };
  assign ctr_rekey_in = {
    rekey.ctr_req_inc,
    rekey.ctr_req_roll,
    rekey.ctr_req_line,
    rekey.ctr_req_keyid,
    INDEX_W'(rekey.ctr_req_entry)
  };

  sme_skid #(
      .WIDTH(CTR_W)
  ) u_ctr_trk_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (trk.ctr_req_valid),
      .in_ready (ctr_trk_ready),
      .in_data  (ctr_trk_in),
      .out_valid(ctr_trk_valid),
      .out_ready(ctr_trk_grant),
      .out_data (ctr_trk)
  );

  sme_skid #(
      .WIDTH(CTR_W)
  ) u_ctr_rekey_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (rekey.ctr_req_valid),
      .in_ready (ctr_rekey_ready),
      .in_data  (ctr_rekey_in),
      .out_valid(ctr_rekey_valid),
      .out_ready(ctr_rekey_grant),
      .out_data (ctr_rekey)
  );

  assign trk.ctr_req_ready = rst_n && ctr_trk_ready;
  assign rekey.ctr_req_ready = rst_n && ctr_rekey_ready;

  // Rekey first
  assign ctr_room = !ctr_valid_q || cache.ctr_req_ready;
  assign ctr_rekey_grant = ctr_room;
  assign ctr_trk_grant = ctr_room && !ctr_rekey_valid;
  assign ctr_rekey_taken = ctr_rekey_valid && ctr_rekey_grant;
  assign ctr_trk_taken = ctr_trk_valid && ctr_trk_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_valid_q <= 1'b0;
    end else if (ctr_room) begin
      ctr_valid_q <= ctr_rekey_taken || ctr_trk_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (ctr_rekey_taken) begin
      ctr_q        <= ctr_rekey;
      ctr_client_q <= 1'b1;
    end else if (ctr_trk_taken) begin
      ctr_q        <= ctr_trk;
      ctr_client_q <= 1'b0;
    end
  end

  assign cache.ctr_req_valid = rst_n && ctr_valid_q;
  assign {cache.ctr_req_inc, cache.ctr_req_roll, cache.ctr_req_line, cache.ctr_req_keyid} =
      ctr_q[CTR_W-1:INDEX_W];
  assign cache.ctr_req_entry = {ctr_client_q, ctr_q[INDEX_W-1:0]};

  // ---------------------------------------------------------------------------------
  // MAC requests

  assign mac_trk_in = {
    trk.mac_req_write,
    trk.mac_req_line,
    trk.mac_req_tag,
    trk.mac_req_keyid,
    INDEX_W'(trk.mac_req_entry)
  };
  assign mac_rekey_in = {
    rekey.mac_req_write,
    rekey.mac_req_line,
    rekey.mac_req_tag,
    rekey.mac_req_keyid,
    INDEX_W'(rekey.mac_req_entry)
  };

  sme_skid #(
      .WIDTH(MAC_W)
  ) u_mac_trk_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (trk.mac_req_valid),
      .in_ready (mac_trk_ready),
      .in_data  (mac_trk_in),
      .out_valid(mac_trk_valid),
      .out_ready(mac_trk_grant),
      .out_data (mac_trk)
  );

  sme_skid #(
      .WIDTH(MAC_W)
  ) u_mac_rekey_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .enable   (1'b1),
      .in_valid (rekey.mac_req_valid),
      .in_ready (mac_rekey_ready),
      .in_data  (mac_rekey_in),
      .out_valid(mac_rekey_valid),
      .out_ready(mac_rekey_grant),
      .out_data (mac_rekey)
  );

  assign trk.mac_req_ready = rst_n && mac_trk_ready;
  assign rekey.mac_req_ready = rst_n && mac_rekey_ready;

  assign mac_room = !mac_valid_q || cache.mac_req_ready;
  assign mac_rekey_grant = mac_room;
  assign mac_trk_grant = mac_room && !mac_rekey_valid;
  assign mac_rekey_taken = mac_rekey_valid && mac_rekey_grant;
  assign mac_trk_taken = mac_trk_valid && mac_trk_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_valid_q <= 1'b0;
    end else if (mac_room) begin
      mac_valid_q <= mac_rekey_taken || mac_trk_taken;
    end
  end

  always_ff @(posedge clk) begin
    if (mac_rekey_taken) begin
      mac_q        <= mac_rekey;
      mac_client_q <= 1'b1;
    end else if (mac_trk_taken) begin
      mac_q        <= mac_trk;
      mac_client_q <= 1'b0;
    end
  end

  assign cache.mac_req_valid = rst_n && mac_valid_q;
  assign {cache.mac_req_write, cache.mac_req_line, cache.mac_req_tag, cache.mac_req_keyid} =
      mac_q[MAC_W-1:INDEX_W];
  assign cache.mac_req_entry = {mac_client_q, mac_q[INDEX_W-1:0]};

  // ---------------------------------------------------------------------------------
  // Answers, by the client bit of the entry

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_rsp_trk_q   <= 1'b0;
      ctr_rsp_rekey_q <= 1'b0;
      ctr_ans_trk_q   <= 1'b0;
      ctr_ans_rekey_q <= 1'b0;
      mac_rsp_trk_q   <= 1'b0;
      mac_rsp_rekey_q <= 1'b0;
      mac_ans_trk_q   <= 1'b0;
      mac_ans_rekey_q <= 1'b0;
    end else begin
      ctr_rsp_trk_q   <= cache.ctr_rsp_valid && !cache.ctr_rsp_entry[ENTRY_W-1];
      ctr_rsp_rekey_q <= cache.ctr_rsp_valid && cache.ctr_rsp_entry[ENTRY_W-1];
      ctr_ans_trk_q   <= cache.ctr_ans_valid && !cache.ctr_ans_entry[ENTRY_W-1];
      ctr_ans_rekey_q <= cache.ctr_ans_valid && cache.ctr_ans_entry[ENTRY_W-1];
      mac_rsp_trk_q   <= cache.mac_rsp_valid && !cache.mac_rsp_entry[ENTRY_W-1];
      mac_rsp_rekey_q <= cache.mac_rsp_valid && cache.mac_rsp_entry[ENTRY_W-1];
      mac_ans_trk_q   <= cache.mac_ans_valid && !cache.mac_ans_entry[ENTRY_W-1];
      mac_ans_rekey_q <= cache.mac_ans_valid && cache.mac_ans_entry[ENTRY_W-1];
    end
  end

  always_ff @(posedge clk) begin
    ctr_rsp_entry_q    <= cache.ctr_rsp_entry[CLIENT_W-1:0];
    ctr_rsp_major_q    <= cache.ctr_rsp_major;
    ctr_rsp_minor_q    <= cache.ctr_rsp_minor;
    ctr_rsp_overflow_q <= cache.ctr_rsp_overflow;
    ctr_rsp_fail_q     <= cache.ctr_rsp_fail;
    ctr_rsp_line_q     <= cache.ctr_rsp_line;
    ctr_rsp_again_q    <= cache.ctr_rsp_again;
    ctr_ans_entry_q    <= cache.ctr_ans_entry[CLIENT_W-1:0];
    ctr_ans_major_q    <= cache.ctr_ans_major;
    ctr_ans_minor_q    <= cache.ctr_ans_minor;
    ctr_ans_overflow_q <= cache.ctr_ans_overflow;
    ctr_ans_fail_q     <= cache.ctr_ans_fail;
    ctr_ans_line_q     <= cache.ctr_ans_line;
    ctr_ans_again_q    <= cache.ctr_ans_again;
    mac_rsp_entry_q    <= cache.mac_rsp_entry[CLIENT_W-1:0];
    mac_rsp_slot_q     <= cache.mac_rsp_slot;
    mac_rsp_fail_q     <= cache.mac_rsp_fail;
    mac_rsp_again_q    <= cache.mac_rsp_again;
    mac_ans_entry_q    <= cache.mac_ans_entry[CLIENT_W-1:0];
    mac_ans_slot_q     <= cache.mac_ans_slot;
    mac_ans_fail_q     <= cache.mac_ans_fail;
    mac_ans_again_q    <= cache.mac_ans_again;
  end

  // Counter responses
  assign rekey.ctr_rsp_valid = ctr_rsp_rekey_q;
  assign trk.ctr_rsp_valid = ctr_rsp_trk_q;
  assign rekey.ctr_rsp_entry = REKEY_W'(ctr_rsp_entry_q);
  assign trk.ctr_rsp_entry = TRK_W'(ctr_rsp_entry_q);
  assign rekey.ctr_rsp_major = ctr_rsp_major_q;
  assign trk.ctr_rsp_major = ctr_rsp_major_q;
  assign rekey.ctr_rsp_minor = ctr_rsp_minor_q;
  assign trk.ctr_rsp_minor = ctr_rsp_minor_q;
  assign rekey.ctr_rsp_overflow = ctr_rsp_overflow_q;
  assign trk.ctr_rsp_overflow = ctr_rsp_overflow_q;
  assign rekey.ctr_rsp_fail = ctr_rsp_fail_q;
  assign trk.ctr_rsp_fail = ctr_rsp_fail_q;
  assign rekey.ctr_rsp_line = ctr_rsp_line_q;
  assign trk.ctr_rsp_line = ctr_rsp_line_q;
  assign rekey.ctr_rsp_again = ctr_rsp_again_q;
  assign trk.ctr_rsp_again = ctr_rsp_again_q;

  // Counter answers from the wait lists
  assign rekey.ctr_ans_valid = ctr_ans_rekey_q;
  assign trk.ctr_ans_valid = ctr_ans_trk_q;
  assign rekey.ctr_ans_entry = REKEY_W'(ctr_ans_entry_q);
  assign trk.ctr_ans_entry = TRK_W'(ctr_ans_entry_q);
  assign rekey.ctr_ans_major = ctr_ans_major_q;
  assign trk.ctr_ans_major = ctr_ans_major_q;
  assign rekey.ctr_ans_minor = ctr_ans_minor_q;
  assign trk.ctr_ans_minor = ctr_ans_minor_q;
  assign rekey.ctr_ans_overflow = ctr_ans_overflow_q;
  assign trk.ctr_ans_overflow = ctr_ans_overflow_q;
  assign rekey.ctr_ans_fail = ctr_ans_fail_q;
  assign trk.ctr_ans_fail = ctr_ans_fail_q;
  assign rekey.ctr_ans_line = ctr_ans_line_q;
  assign trk.ctr_ans_line = ctr_ans_line_q;
  assign rekey.ctr_ans_again = ctr_ans_again_q;
  assign trk.ctr_ans_again = ctr_ans_again_q;

  // MAC responses
  assign rekey.mac_rsp_valid = mac_rsp_rekey_q;
  assign trk.mac_rsp_valid = mac_rsp_trk_q;
  assign rekey.mac_rsp_entry = REKEY_W'(mac_rsp_entry_q);
  assign trk.mac_rsp_entry = TRK_W'(mac_rsp_entry_q);
  assign rekey.mac_rsp_slot = mac_rsp_slot_q;
  assign trk.mac_rsp_slot = mac_rsp_slot_q;
  assign rekey.mac_rsp_fail = mac_rsp_fail_q;
  assign trk.mac_rsp_fail = mac_rsp_fail_q;
  assign rekey.mac_rsp_again = mac_rsp_again_q;
  assign trk.mac_rsp_again = mac_rsp_again_q;

  // MAC answers from the wait lists
  assign rekey.mac_ans_valid = mac_ans_rekey_q;
  assign trk.mac_ans_valid = mac_ans_trk_q;
  assign rekey.mac_ans_entry = REKEY_W'(mac_ans_entry_q);
  assign trk.mac_ans_entry = TRK_W'(mac_ans_entry_q);
  assign rekey.mac_ans_slot = mac_ans_slot_q;
  assign trk.mac_ans_slot = mac_ans_slot_q;
  assign rekey.mac_ans_fail = mac_ans_fail_q;
  assign trk.mac_ans_fail = mac_ans_fail_q;
  assign rekey.mac_ans_again = mac_ans_again_q;
  assign trk.mac_ans_again = mac_ans_again_q;

endmodule
