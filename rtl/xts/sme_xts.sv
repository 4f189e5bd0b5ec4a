// XTS tweaks and the whitening around the AES data group. A tweak request encrypts
// the line's byte address on the mask lane under the tweak key and returns T with
// T*a, T*a^2 and T*a^3. Read and write lines are XORed with their tweaks on the way
// into the data group and again on the way out, the second time from a delay line as
// deep as the lane. Every request waits in a two-entry slice and every result is
// registered after its XOR, so a line spends the lane latency plus two cycles here.
module sme_xts
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_xts_if.xts    trk,
    sme_aes_if.client aes_rd,
    sme_aes_if.client aes_wr,
    sme_aes_if.client aes_tw
);

  localparam int unsigned DELAY_W = $clog2(SME_AES_LAT);

  typedef struct packed {
    sme_trk_idx_t entry;
    sme_keyid_t   keyid;
    sme_line_t    line;
  } sme_xts_tweak_req_t;

  typedef struct packed {
    sme_trk_idx_t entry;
    sme_keyid_t   keyid;
    sme_data_t    data;
    sme_data_t    tweaks;
  } sme_xts_line_req_t;

  // Multiply by alpha, little-endian convention
  function automatic sme_block_t mul_alpha(sme_block_t value);
    return {value[SME_BLOCK_W-2:0], 1'b0} ^ SME_BLOCK_W'(8'h87 & {8{value[SME_BLOCK_W-1]}});
  endfunction

  sme_xts_tweak_req_t               tw_in;
  sme_xts_tweak_req_t               tw_out;
  logic                             tw_out_valid;
  logic                             tw_ready_q;
  sme_block_t                       tweak_base;
  sme_block_t                       tweak_alpha1;
  sme_block_t                       tweak_alpha2;
  sme_block_t                       tweak_alpha3;
  logic                             tw_rsp_valid_q;
  sme_trk_idx_t                     tw_rsp_entry_q;
  sme_data_t                        tw_rsp_tweaks_q;
  logic                             tw_grant;
  logic                             tw_grant_q;

  sme_xts_line_req_t                rd_in;
  sme_xts_line_req_t                rd_out;
  logic                             rd_out_valid;
  logic                             rd_ready_q;
  logic                             rd_grant;
  logic                             rd_grant_q;
  logic                             rd_rsp_valid_q;
  sme_trk_idx_t                     rd_rsp_entry_q;
  sme_data_t                        rd_rsp_data_q;

  sme_xts_line_req_t                wr_in;
  sme_xts_line_req_t                wr_out;
  logic                             wr_out_valid;
  logic                             wr_ready_q;
  logic                             wr_grant;
  logic                             wr_rsp_valid_q;
  sme_trk_idx_t                     wr_rsp_entry_q;
  sme_data_t                        wr_rsp_data_q;

  logic               [DELAY_W-1:0] delay_wr_ptr;
  logic               [DELAY_W-1:0] delay_rd_ptr;
  sme_data_t                        rd_tweaks_late;
  sme_data_t                        wr_tweaks_late;

  // Request slices
  //
  // The spare entries of the slices are unused, because their lines go on to the
  // lanes through the main entry.
  assign tw_in = '{entry: trk.tw_entry, keyid: trk.tw_keyid, line: trk.tw_line};
  assign rd_in = '{
          entry: trk.rd_entry,
          keyid: trk.rd_keyid,
          data: trk.rd_data ^ trk.rd_tweaks,
          tweaks: trk.rd_tweaks
      };
  assign wr_in = '{
          entry: trk.wr_entry,
          keyid: trk.wr_keyid,
          data: trk.wr_data ^ trk.wr_tweaks,
          tweaks: trk.wr_tweaks
      };

  /* verilator lint_off PINCONNECTEMPTY */
  sme_axi_in_skid #(
      .ENTRY_T(sme_xts_tweak_req_t)
  ) u_tw_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .in_valid   (trk.tw_valid),
      .in_ready   (tw_ready_q),
      .in_data    (tw_in),
      .out_valid  (tw_out_valid),
      .out_ready  (aes_tw.req_ready),
      .out_data   (tw_out),
      .spare_valid(),
      .spare_data ()
  );

  sme_axi_in_skid #(
      .ENTRY_T(sme_xts_line_req_t)
  ) u_rd_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .in_valid   (trk.rd_valid),
      .in_ready   (rd_ready_q),
      .in_data    (rd_in),
      .out_valid  (rd_out_valid),
      .out_ready  (aes_rd.req_ready),
      .out_data   (rd_out),
      .spare_valid(),
      .spare_data ()
  );

  sme_axi_in_skid #(
      .ENTRY_T(sme_xts_line_req_t)
  ) u_wr_slice (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (1'b1),
      .in_valid   (trk.wr_valid),
      .in_ready   (wr_ready_q),
      .in_data    (wr_in),
      .out_valid  (wr_out_valid),
      .out_ready  (aes_wr.req_ready),
      .out_data   (wr_out),
      .spare_valid(),
      .spare_data ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Readies and valids are masked in reset because the first reset edge has not yet
  // cleared the flops behind them
  assign trk.tw_ready        = rst_n && tw_ready_q;
  assign trk.rd_ready        = rst_n && rd_ready_q;
  assign trk.wr_ready        = rst_n && wr_ready_q;

  // Tweak encryption on the mask lane
  assign aes_tw.req_valid    = rst_n && tw_out_valid;
  assign aes_tw.req_keyid    = tw_out.keyid;
  assign aes_tw.req_internal = 1'b0;
  assign aes_tw.req_key_sel  = SME_KSEL_TWEAK;
  assign aes_tw.req_data     = SME_BLOCK_W'({tw_out.line, SME_LINE_OFS_W'(0)});
  assign tw_grant            = aes_tw.req_valid && aes_tw.req_ready;

  always_comb begin
    aes_tw.req_tag = '0;
    aes_tw.req_tag[SME_TRK_IDX_W-1:0] = tw_out.entry;
  end

  // Alpha multiples
  assign tweak_base          = aes_tw.rsp_data;
  assign tweak_alpha1        = mul_alpha(tweak_base);
  assign tweak_alpha2        = mul_alpha(tweak_alpha1);
  assign tweak_alpha3        = mul_alpha(tweak_alpha2);

  // Read decryption
  assign aes_rd.req_valid    = rst_n && rd_out_valid;
  assign aes_rd.req_keyid    = rd_out.keyid;
  assign aes_rd.req_internal = 1'b0;
  assign aes_rd.req_key_sel  = SME_KSEL_DEC;
  assign aes_rd.req_data     = rd_out.data;
  assign rd_grant            = aes_rd.req_valid && aes_rd.req_ready;

  always_comb begin
    aes_rd.req_tag = '0;
    aes_rd.req_tag[SME_TRK_IDX_W-1:0] = rd_out.entry;
  end

  // Write encryption
  assign aes_wr.req_valid    = rst_n && wr_out_valid;
  assign aes_wr.req_keyid    = wr_out.keyid;
  assign aes_wr.req_internal = 1'b0;
  assign aes_wr.req_key_sel  = SME_KSEL_ENC;
  assign aes_wr.req_data     = wr_out.data;
  assign wr_grant            = aes_wr.req_valid && aes_wr.req_ready;

  always_comb begin
    aes_wr.req_tag = '0;
    aes_wr.req_tag[SME_TRK_IDX_W-1:0] = wr_out.entry;
  end

  // Results, registered after the post-whitening
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_rsp_valid_q <= 1'b0;
      rd_rsp_valid_q <= 1'b0;
      wr_rsp_valid_q <= 1'b0;
      rd_grant_q     <= 1'b0;
      tw_grant_q     <= 1'b0;
    end else begin
      tw_rsp_valid_q <= aes_tw.rsp_valid;
      rd_rsp_valid_q <= aes_rd.rsp_valid;
      wr_rsp_valid_q <= aes_wr.rsp_valid;
      rd_grant_q     <= rd_grant;
      tw_grant_q     <= tw_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (aes_tw.rsp_valid) begin
      tw_rsp_entry_q  <= aes_tw.rsp_tag[SME_TRK_IDX_W-1:0];
      tw_rsp_tweaks_q <= {tweak_alpha3, tweak_alpha2, tweak_alpha1, tweak_base};
    end
    if (aes_rd.rsp_valid) begin
      rd_rsp_entry_q <= aes_rd.rsp_tag[SME_TRK_IDX_W-1:0];
      rd_rsp_data_q  <= aes_rd.rsp_data ^ rd_tweaks_late;
    end
    if (aes_wr.rsp_valid) begin
      wr_rsp_entry_q <= aes_wr.rsp_tag[SME_TRK_IDX_W-1:0];
      wr_rsp_data_q  <= aes_wr.rsp_data ^ wr_tweaks_late;
    end
  end

  assign trk.tw_rsp_valid  = rst_n && tw_rsp_valid_q;
  assign trk.tw_rsp_entry  = tw_rsp_entry_q;
  assign trk.tw_rsp_tweaks = tw_rsp_tweaks_q;
  assign trk.tw_grant      = rst_n && tw_grant_q;
  assign trk.rd_rsp_valid  = rst_n && rd_rsp_valid_q;
  assign trk.rd_rsp_entry  = rd_rsp_entry_q;
  assign trk.rd_rsp_data   = rd_rsp_data_q;
  assign trk.rd_grant      = rst_n && rd_grant_q;
  assign trk.wr_rsp_valid  = rst_n && wr_rsp_valid_q;
  assign trk.wr_rsp_entry  = wr_rsp_entry_q;
  assign trk.wr_rsp_data   = wr_rsp_data_q;

  // Tweak delay lines
  //
  // A tweak is written in its grant cycle and read back SME_AES_LAT - 1 cycles later,
  // so it leaves the RAM in the same cycle as its lane result. The pointer runs every
  // cycle, which keeps the spacing fixed without tracking valids.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      delay_wr_ptr <= '0;
    end else if (delay_wr_ptr == DELAY_W'(SME_AES_LAT - 1)) begin
      delay_wr_ptr <= '0;
    end else begin
      delay_wr_ptr <= delay_wr_ptr + 1'b1;
    end
  end

  assign delay_rd_ptr = (delay_wr_ptr == DELAY_W'(SME_AES_LAT - 1)) ? '0 : delay_wr_ptr + 1'b1;

  sme_ram_1r1w #(
      .DEPTH(SME_AES_LAT),
      .WIDTH(SME_DATA_W)
  ) u_rd_delay (
      .clk    (clk),
      .wr_en  (rd_grant),
      .wr_addr(delay_wr_ptr),
      .wr_data(rd_out.tweaks),
      .rd_en  (1'b1),
      .rd_addr(delay_rd_ptr),
      .rd_data(rd_tweaks_late)
  );

  sme_ram_1r1w #(
      .DEPTH(SME_AES_LAT),
      .WIDTH(SME_DATA_W)
  ) u_wr_delay (
      .clk    (clk),
      .wr_en  (wr_grant),
      .wr_addr(delay_wr_ptr),
      .wr_data(wr_out.tweaks),
      .rd_en  (1'b1),
      .rd_addr(delay_rd_ptr),
      .rd_data(wr_tweaks_late)
  );

endmodule
