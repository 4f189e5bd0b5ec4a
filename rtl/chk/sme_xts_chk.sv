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
  logic rd_take;
  logic wr_take;

  assign tw_grant = aes_tw.req_valid && aes_tw.req_ready;
  assign rd_grant = aes_rd.req_valid && aes_rd.req_ready;
  assign wr_grant = aes_wr.req_valid && aes_wr.req_ready;
  assign rd_take  = trk.rd_valid && trk.rd_ready;
  assign wr_take  = trk.wr_valid && trk.wr_ready;

  // Grant history, cleared by reset because the lanes drop their work. A result reaches
  // the tracker one cycle after the lane returns it.
  logic [LAT:0] tw_history;
  logic [LAT:0] rd_history;
  logic [LAT:0] wr_history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_history <= '0;
      rd_history <= '0;
      wr_history <= '0;
    end else begin
      tw_history <= {tw_history[LAT-1:0], tw_grant};
      rd_history <= {rd_history[LAT-1:0], rd_grant};
      wr_history <= {wr_history[LAT-1:0], wr_grant};
    end
  end

  // Lines taken from the tracker and not yet granted, in order, and the tweaks of each
  // grant until its result
  localparam int unsigned SLICE = 2;

  sme_data_t   rd_taken_data  [SLICE];
  sme_data_t   rd_taken_tweaks[SLICE];
  sme_data_t   wr_taken_data  [SLICE];
  sme_data_t   wr_taken_tweaks[SLICE];
  int unsigned rd_count;
  int unsigned wr_count;
  sme_data_t   rd_grant_tweaks[LAT+1];
  sme_data_t   wr_grant_tweaks[LAT+1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_count <= 0;
      wr_count <= 0;
    end else begin
      rd_count <= rd_count + 32'(rd_take) - 32'(rd_grant);
      wr_count <= wr_count + 32'(wr_take) - 32'(wr_grant);
      if (rd_grant) begin
        rd_taken_data[0]   <= rd_taken_data[1];
        rd_taken_tweaks[0] <= rd_taken_tweaks[1];
      end
      if (rd_take) begin
        rd_taken_data[rd_count-32'(rd_grant)]   <= trk.rd_data;
        rd_taken_tweaks[rd_count-32'(rd_grant)] <= trk.rd_tweaks;
      end
      if (wr_grant) begin
        wr_taken_data[0]   <= wr_taken_data[1];
        wr_taken_tweaks[0] <= wr_taken_tweaks[1];
      end
      if (wr_take) begin
        wr_taken_data[wr_count-32'(wr_grant)]   <= trk.wr_data;
        wr_taken_tweaks[wr_count-32'(wr_grant)] <= trk.wr_tweaks;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_grant_tweaks[0] <= rd_taken_tweaks[0];
    wr_grant_tweaks[0] <= wr_taken_tweaks[0];
    for (int i = 1; i <= LAT; i++) begin
      rd_grant_tweaks[i] <= rd_grant_tweaks[i-1];
      wr_grant_tweaks[i] <= wr_grant_tweaks[i-1];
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
  a_ready_known :
  assert property (!$isunknown({trk.tw_ready, trk.rd_ready, trk.wr_ready}));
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

  // A lane request is held until its grant
  a_tw_hold :
  assert property (aes_tw.req_valid && !aes_tw.req_ready |=> aes_tw.req_valid && $stable(
      {aes_tw.req_keyid, aes_tw.req_data, aes_tw.req_tag}
  ));
  a_rd_hold :
  assert property (aes_rd.req_valid && !aes_rd.req_ready |=> aes_rd.req_valid && $stable(
      {aes_rd.req_keyid, aes_rd.req_data, aes_rd.req_tag}
  ));
  a_wr_hold :
  assert property (aes_wr.req_valid && !aes_wr.req_ready |=> aes_wr.req_valid && $stable(
      {aes_wr.req_keyid, aes_wr.req_data, aes_wr.req_tag}
  ));

  // Lines go to the lanes in the order taken, pre-whitened, and never more than the
  // slice holds wait here
  a_rd_count :
  assert property (rd_count <= SLICE && (!rd_grant || rd_count != 0));
  a_wr_count :
  assert property (wr_count <= SLICE && (!wr_grant || wr_count != 0));
  a_rd_pre :
  assert property (rd_grant |-> aes_rd.req_data == (rd_taken_data[0] ^ rd_taken_tweaks[0]));
  a_wr_pre :
  assert property (wr_grant |-> aes_wr.req_data == (wr_taken_data[0] ^ wr_taken_tweaks[0]));

  // Tweak input is a byte address of a line
  a_tw_data :
  assert property (aes_tw.req_valid |-> aes_tw.req_data[SME_LINE_OFS_W-1:0] == '0 &&
      aes_tw.req_data[SME_BLOCK_W-1:SME_LINE_OFS_W+SME_LINE_W] == '0);

  // Fixed latency, grant to result
  //
  // TICKCOUNT is waived because these checks must look back over the whole lane.
  /* verilator lint_off TICKCOUNT */
  a_tw_lat :
  assert property (trk.tw_rsp_valid == tw_history[LAT]);
  a_rd_lat :
  assert property (trk.rd_rsp_valid == rd_history[LAT]);
  a_wr_lat :
  assert property (trk.wr_rsp_valid == wr_history[LAT]);
  a_rd_grant :
  assert property (trk.rd_grant == rd_history[0]);
  a_tw_grant :
  assert property (trk.tw_grant == tw_history[0]);

  a_tw_tag :
  assert property (aes_tw.rsp_valid |-> aes_tw.rsp_tag == $past(aes_tw.req_tag, LAT));
  a_rd_tag :
  assert property (aes_rd.rsp_valid |-> aes_rd.rsp_tag == $past(aes_rd.req_tag, LAT));
  a_wr_tag :
  assert property (aes_wr.rsp_valid |-> aes_wr.rsp_tag == $past(aes_wr.req_tag, LAT));

  a_tw_entry :
  assert property (trk.tw_rsp_valid |-> trk.tw_rsp_entry == $past(
      aes_tw.req_tag[SME_TRK_IDX_W-1:0], LAT + 1
  ));
  a_rd_entry :
  assert property (trk.rd_rsp_valid |-> trk.rd_rsp_entry == $past(
      aes_rd.req_tag[SME_TRK_IDX_W-1:0], LAT + 1
  ));
  a_wr_entry :
  assert property (trk.wr_rsp_valid |-> trk.wr_rsp_entry == $past(
      aes_wr.req_tag[SME_TRK_IDX_W-1:0], LAT + 1
  ));

  // Whitening with the tweaks of the same grant
  a_rd_post :
  assert property (trk.rd_rsp_valid |-> trk.rd_rsp_data == ($past(
      aes_rd.rsp_data
  ) ^ rd_grant_tweaks[LAT]));
  a_wr_post :
  assert property (trk.wr_rsp_valid |-> trk.wr_rsp_data == ($past(
      aes_wr.rsp_data
  ) ^ wr_grant_tweaks[LAT]));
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
  assert property (trk.tw_rsp_valid |-> trk.tw_rsp_tweaks[SME_BLOCK_W-1:0] == $past(
      aes_tw.rsp_data
  ));

endmodule

bind sme_xts sme_xts_chk u_xts_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .trk   (trk),
    .aes_rd(aes_rd),
    .aes_wr(aes_wr),
    .aes_tw(aes_tw)
);
