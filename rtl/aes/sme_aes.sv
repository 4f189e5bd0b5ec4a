// Five AES-256 lanes behind two admission schedulers. Lanes 0 to 3 form the data group and
// take one line (four blocks, one key and direction) per clock. Lane 4 is the mask lane and
// takes one block per clock. Every result returns to its requester exactly SME_AES_LAT cycles
// after the grant, because the lanes never stall.
module sme_aes
  import sme_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
          sme_keyrd_if.reader keyrd_data,
          sme_keyrd_if.reader keyrd_mask,
          sme_aes_if.lane     xts_rd,
          sme_aes_if.lane     gcm_rd,
          sme_aes_if.lane     rekey,
          sme_aes_if.lane     xts_wr,
          sme_aes_if.lane     gcm_wr,
          sme_aes_if.lane     meta,
          sme_aes_if.lane     tweak,
          sme_aes_if.lane     mask,
          sme_aes_if.lane     keys
);

  localparam int unsigned DATA_REQUESTERS = 5;
  localparam int unsigned MASK_REQUESTERS = 4;
  localparam int unsigned DATA_W = SME_LINE_BLOCKS * SME_BLOCK_W;
  localparam int unsigned MASK_W = SME_BLOCK_W;
  localparam int unsigned TAG_W = xts_rd.TAG_W;
  localparam int unsigned AGE_LIMIT = 48;

  // Every requester of a group must match the group's widths
  if (gcm_rd.TAG_W != TAG_W || rekey.TAG_W != TAG_W || xts_wr.TAG_W != TAG_W ||
      gcm_wr.TAG_W != TAG_W || meta.TAG_W != TAG_W || tweak.TAG_W != TAG_W ||
      mask.TAG_W != TAG_W || keys.TAG_W != TAG_W) begin : g_bad_tag
    $error("sme_aes requesters must share one tag width");
  end
  if (xts_rd.BLOCKS != SME_LINE_BLOCKS || gcm_rd.BLOCKS != SME_LINE_BLOCKS ||
      rekey.BLOCKS != SME_LINE_BLOCKS || xts_wr.BLOCKS != SME_LINE_BLOCKS ||
      gcm_wr.BLOCKS != SME_LINE_BLOCKS || meta.BLOCKS != 1 || tweak.BLOCKS != 1 ||
      mask.BLOCKS != 1 || keys.BLOCKS != 1) begin : g_bad_width
    $error("sme_aes data group requesters carry a line, mask lane requesters one block");
  end

  // Data group requesters, lowest priority first
  logic         [DATA_REQUESTERS-1:0]             data_req_valid;
  sme_keyid_t   [DATA_REQUESTERS-1:0]             data_req_keyid;
  logic         [DATA_REQUESTERS-1:0]             data_req_internal;
  sme_key_sel_e [DATA_REQUESTERS-1:0]             data_req_key_sel;
  logic         [DATA_REQUESTERS-1:0][DATA_W-1:0] data_req_data;
  logic         [DATA_REQUESTERS-1:0][ TAG_W-1:0] data_req_tag;
  logic         [DATA_REQUESTERS-1:0]             data_req_ready;
  logic         [DATA_REQUESTERS-1:0]             data_rsp_valid;

  assign data_req_valid = {
    gcm_wr.req_valid, xts_wr.req_valid, rekey.req_valid, gcm_rd.req_valid, xts_rd.req_valid
  };
  assign data_req_keyid = {
    gcm_wr.req_keyid, xts_wr.req_keyid, rekey.req_keyid, gcm_rd.req_keyid, xts_rd.req_keyid
  };
  assign data_req_internal = {
    gcm_wr.req_internal,
    xts_wr.req_internal,
    rekey.req_internal,
    gcm_rd.req_internal,
    xts_rd.req_internal
  };
  assign data_req_key_sel = {
    gcm_wr.req_key_sel,
    xts_wr.req_key_sel,
    rekey.req_key_sel,
    gcm_rd.req_key_sel,
    xts_rd.req_key_sel
  };
  assign data_req_data = {
    gcm_wr.req_data, xts_wr.req_data, rekey.req_data, gcm_rd.req_data, xts_rd.req_data
  };
  assign data_req_tag = {
    gcm_wr.req_tag, xts_wr.req_tag, rekey.req_tag, gcm_rd.req_tag, xts_rd.req_tag
  };
  assign {
    gcm_wr.req_ready, xts_wr.req_ready, rekey.req_ready, gcm_rd.req_ready, xts_rd.req_ready
  } = data_req_ready;

  // Mask lane requesters, lowest priority first
  logic         [MASK_REQUESTERS-1:0]             mask_req_valid;
  sme_keyid_t   [MASK_REQUESTERS-1:0]             mask_req_keyid;
  logic         [MASK_REQUESTERS-1:0]             mask_req_internal;
  sme_key_sel_e [MASK_REQUESTERS-1:0]             mask_req_key_sel;
  logic         [MASK_REQUESTERS-1:0][MASK_W-1:0] mask_req_data;
  logic         [MASK_REQUESTERS-1:0][ TAG_W-1:0] mask_req_tag;
  logic         [MASK_REQUESTERS-1:0]             mask_req_ready;
  logic         [MASK_REQUESTERS-1:0]             mask_rsp_valid;

  assign mask_req_valid = {keys.req_valid, mask.req_valid, tweak.req_valid, meta.req_valid};
  assign mask_req_keyid = {keys.req_keyid, mask.req_keyid, tweak.req_keyid, meta.req_keyid};
  assign mask_req_internal = {
    keys.req_internal, mask.req_internal, tweak.req_internal, meta.req_internal
  };
  assign mask_req_key_sel = {
    keys.req_key_sel, mask.req_key_sel, tweak.req_key_sel, meta.req_key_sel
  };
  assign mask_req_data = {keys.req_data, mask.req_data, tweak.req_data, meta.req_data};
  assign mask_req_tag = {keys.req_tag, mask.req_tag, tweak.req_tag, meta.req_tag};
  assign {keys.req_ready, mask.req_ready, tweak.req_ready, meta.req_ready} = mask_req_ready;

  // Data group
  logic                       data_sel_valid;
  logic                       data_sel_decrypt;
  logic [DATA_REQUESTERS-1:0] data_sel_route;
  logic [          TAG_W-1:0] data_sel_tag;
  logic [         DATA_W-1:0] data_sel_data;
  logic [DATA_REQUESTERS-1:0] data_out_route;
  logic [          TAG_W-1:0] data_out_tag;
  logic [         DATA_W-1:0] data_out_data;

  sme_aes_sched #(
      .REQUESTERS(DATA_REQUESTERS),
      .AGE_LIMIT (AGE_LIMIT),
      .DATA_W    (DATA_W),
      .TAG_W     (TAG_W)
  ) u_data_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (data_req_valid),
      .req_keyid   (data_req_keyid),
      .req_internal(data_req_internal),
      .req_key_sel (data_req_key_sel),
      .req_data    (data_req_data),
      .req_tag     (data_req_tag),
      .req_ready   (data_req_ready),
      .keyrd       (keyrd_data),
      .sel_valid   (data_sel_valid),
      .sel_decrypt (data_sel_decrypt),
      .sel_route   (data_sel_route),
      .sel_tag     (data_sel_tag),
      .sel_data    (data_sel_data)
  );

  // The requester valids travel beside the lane in a reset pipeline of their own, so that
  // each rsp_valid leaves from one flop. The lane's own valid is not needed.
  /* verilator lint_off PINCONNECTEMPTY */
  sme_aes_lane #(
      .BLOCKS(SME_LINE_BLOCKS),
      .SIDE_W(TAG_W)
  ) u_data_lanes (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (data_sel_valid),
      .in_decrypt(data_sel_decrypt),
      .in_side   (data_sel_tag),
      .in_data   (data_sel_data),
      .key       (keyrd_data.key),
      .out_valid (),
      .out_side  (data_out_tag),
      .out_data  (data_out_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [DATA_REQUESTERS-1:0] data_route_pipe[SME_AES_LAT];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SME_AES_LAT; i++) data_route_pipe[i] <= '0;
    end else begin
      data_route_pipe[0] <= data_sel_route;
      for (int unsigned i = 1; i < SME_AES_LAT; i++) data_route_pipe[i] <= data_route_pipe[i-1];
    end
  end
  assign data_out_route = data_route_pipe[SME_AES_LAT-1];

  // The last stage clears only at the end of the first reset cycle, so we gate the valids
  // with rst_n to keep them low for the whole reset.
  assign data_rsp_valid = rst_n ? data_out_route : '0;

  // Mask lane
  logic                       mask_sel_valid;
  logic                       mask_sel_decrypt;
  logic [MASK_REQUESTERS-1:0] mask_sel_route;
  logic [          TAG_W-1:0] mask_sel_tag;
  logic [         MASK_W-1:0] mask_sel_data;
  logic [MASK_REQUESTERS-1:0] mask_out_route;
  logic [          TAG_W-1:0] mask_out_tag;
  logic [         MASK_W-1:0] mask_out_data;

  sme_aes_sched #(
      .REQUESTERS(MASK_REQUESTERS),
      .AGE_LIMIT (AGE_LIMIT),
      .DATA_W    (MASK_W),
      .TAG_W     (TAG_W)
  ) u_mask_sched (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_valid   (mask_req_valid),
      .req_keyid   (mask_req_keyid),
      .req_internal(mask_req_internal),
      .req_key_sel (mask_req_key_sel),
      .req_data    (mask_req_data),
      .req_tag     (mask_req_tag),
      .req_ready   (mask_req_ready),
      .keyrd       (keyrd_mask),
      .sel_valid   (mask_sel_valid),
      .sel_decrypt (mask_sel_decrypt),
      .sel_route   (mask_sel_route),
      .sel_tag     (mask_sel_tag),
      .sel_data    (mask_sel_data)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  sme_aes_lane #(
      .BLOCKS(1),
      .SIDE_W(TAG_W)
  ) u_mask_lane (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (mask_sel_valid),
      .in_decrypt(mask_sel_decrypt),
      .in_side   (mask_sel_tag),
      .in_data   (mask_sel_data),
      .key       (keyrd_mask.key),
      .out_valid (),
      .out_side  (mask_out_tag),
      .out_data  (mask_out_data)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [MASK_REQUESTERS-1:0] mask_route_pipe[SME_AES_LAT];
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < SME_AES_LAT; i++) mask_route_pipe[i] <= '0;
    end else begin
      mask_route_pipe[0] <= mask_sel_route;
      for (int unsigned i = 1; i < SME_AES_LAT; i++) mask_route_pipe[i] <= mask_route_pipe[i-1];
    end
  end
  assign mask_out_route = mask_route_pipe[SME_AES_LAT-1];

  assign mask_rsp_valid = rst_n ? mask_out_route : '0;

  // Results go to every requester of the group, rsp_valid picks the owner
  assign {
    gcm_wr.rsp_valid, xts_wr.rsp_valid, rekey.rsp_valid, gcm_rd.rsp_valid, xts_rd.rsp_valid
  } = data_rsp_valid;
  assign xts_rd.rsp_data = data_out_data;
  assign gcm_rd.rsp_data = data_out_data;
  assign rekey.rsp_data = data_out_data;
  assign xts_wr.rsp_data = data_out_data;
  assign gcm_wr.rsp_data = data_out_data;
  assign xts_rd.rsp_tag = data_out_tag;
  assign gcm_rd.rsp_tag = data_out_tag;
  assign rekey.rsp_tag = data_out_tag;
  assign xts_wr.rsp_tag = data_out_tag;
  assign gcm_wr.rsp_tag = data_out_tag;

  assign {keys.rsp_valid, mask.rsp_valid, tweak.rsp_valid, meta.rsp_valid} = mask_rsp_valid;
  assign meta.rsp_data = mask_out_data;
  assign tweak.rsp_data = mask_out_data;
  assign mask.rsp_data = mask_out_data;
  assign keys.rsp_data = mask_out_data;
  assign meta.rsp_tag = mask_out_tag;
  assign tweak.rsp_tag = mask_out_tag;
  assign mask.rsp_tag = mask_out_tag;
  assign keys.rsp_tag = mask_out_tag;

endmodule
