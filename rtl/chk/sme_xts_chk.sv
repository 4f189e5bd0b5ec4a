// Assertions bound into sme_xts
module sme_xts_chk
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_xts_if.xts    trk,
    sme_aes_if.client aes_rd,
    sme_aes_if.client aes_wr,
    sme_aes_if.client aes_tw
);

  localparam int unsigned LAT = SME_AES_LAT;

  function automatic sme_block_t mul_alpha(sme_block_t value);
    sme_block_t product;
    product = value << 1;
    if (value[SME_BLOCK_W-1]) begin
      product[7:0] = product[7:0] ^ 8'h87;
    end
    return product;
  endfunction

  logic tw_grant;
  logic rd_grant;
  logic wr_grant;

  assign tw_grant = aes_tw.req_valid && aes_tw.req_ready;
  assign rd_grant = aes_rd.req_valid && aes_rd.req_ready;
  assign wr_grant = aes_wr.req_valid && aes_wr.req_ready;

  // Grant history, cleared by reset because the lanes drop their work
  logic [LAT-1:0] tw_history;
  logic [LAT-1:0] rd_history;
  logic [LAT-1:0] wr_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_history <= '0;
      rd_history <= '0;
      wr_history <= '0;
    end else begin
      tw_history <= {tw_history[LAT-2:0], tw_grant};
      rd_history <= {rd_history[LAT-2:0], rd_grant};
      wr_history <= {wr_history[LAT-2:0], wr_grant};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known handshakes
  a_valid_known :
  assert property (!$isunknown(
      {trk.tw_valid, trk.rd_valid, trk.wr_valid, tw_grant, rd_grant, wr_grant}
  ));
  a_rsp_valid_known :
  assert property (!$isunknown({trk.tw_rsp_valid, trk.rd_rsp_valid, trk.wr_rsp_valid}));

  // Key selection per lane
  a_tw_key_sel :
  assert property (aes_tw.req_valid |-> aes_tw.req_key_sel == SME_KSEL_TWEAK);
  a_rd_key_sel :
  assert property (aes_rd.req_valid |-> aes_rd.req_key_sel == SME_KSEL_DEC);
  a_wr_key_sel :
  assert property (aes_wr.req_valid |-> aes_wr.req_key_sel == SME_KSEL_ENC);
  a_not_internal :
  assert property (!(aes_tw.req_valid && aes_tw.req_internal) &&
      !(aes_rd.req_valid && aes_rd.req_internal) && !(aes_wr.req_valid && aes_wr.req_internal));

  // Readies follow the grants
  a_tw_ready :
  assert property (trk.tw_ready == aes_tw.req_ready);
  a_rd_ready :
  assert property (trk.rd_ready == aes_rd.req_ready);
  a_wr_ready :
  assert property (trk.wr_ready == aes_wr.req_ready);

  // Tweak input is the byte address, zero above it
  a_tw_data :
  assert property (aes_tw.req_valid |-> aes_tw.req_data == SME_BLOCK_W'({
    trk.tw_line, SME_LINE_OFS_W'(0)
  }));

  // Fixed latency, grant to result
  //
  // TICKCOUNT is waived because these checks must look back over the whole lane.
  /* verilator lint_off TICKCOUNT */
  a_tw_lat :
  assert property (trk.tw_rsp_valid == tw_history[LAT-1]);
  a_rd_lat :
  assert property (trk.rd_rsp_valid == rd_history[LAT-1]);
  a_wr_lat :
  assert property (trk.wr_rsp_valid == wr_history[LAT-1]);

  a_tw_tag :
  assert property (aes_tw.rsp_valid |-> aes_tw.rsp_tag == $past(aes_tw.req_tag, LAT));
  a_rd_tag :
  assert property (aes_rd.rsp_valid |-> aes_rd.rsp_tag == $past(aes_rd.req_tag, LAT));
  a_wr_tag :
  assert property (aes_wr.rsp_valid |-> aes_wr.rsp_tag == $past(aes_wr.req_tag, LAT));

  a_tw_entry :
  assert property (trk.tw_rsp_valid |-> trk.tw_rsp_entry == $past(trk.tw_entry, LAT));
  a_rd_entry :
  assert property (trk.rd_rsp_valid |-> trk.rd_rsp_entry == $past(trk.rd_entry, LAT));
  a_wr_entry :
  assert property (trk.wr_rsp_valid |-> trk.wr_rsp_entry == $past(trk.wr_entry, LAT));

  // Whitening with the tweaks of the same grant
  a_rd_post :
  assert property (trk.rd_rsp_valid |-> trk.rd_rsp_data == (aes_rd.rsp_data ^ $past(
      trk.rd_tweaks, LAT
  )));
  a_wr_post :
  assert property (trk.wr_rsp_valid |-> trk.wr_rsp_data == (aes_wr.rsp_data ^ $past(
      trk.wr_tweaks, LAT
  )));
  /* verilator lint_on TICKCOUNT */

  // Alpha chain
  for (genvar j = 1; j < SME_LINE_BLOCKS; j++) begin : g_alpha
    sme_block_t lower;
    sme_block_t upper;

    assign lower = trk.tw_rsp_tweaks[SME_BLOCK_W*j-SME_BLOCK_W+:SME_BLOCK_W];
    assign upper = trk.tw_rsp_tweaks[SME_BLOCK_W*j+:SME_BLOCK_W];

    a_tw_alpha :
    assert property (trk.tw_rsp_valid |-> upper == mul_alpha(lower));
  end

  a_tw_base :
  assert property (trk.tw_rsp_valid |-> trk.tw_rsp_tweaks[SME_BLOCK_W-1:0] == aes_tw.rsp_data);

endmodule

bind sme_xts sme_xts_chk u_xts_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .trk   (trk),
    .aes_rd(aes_rd),
    .aes_wr(aes_wr),
    .aes_tw(aes_tw)
);
