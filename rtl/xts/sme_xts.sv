// XTS tweaks and the whitening around the AES data group. A tweak request encrypts
// the line's byte address on the mask lane under the tweak key and returns T with
// T*a, T*a^2 and T*a^3. Read and write lines are XORed with their tweaks on the way
// into the data group and again on the way out, the second time from a delay line as
// deep as the lane. Both XORs are combinational, so sme_xts adds no cycle on either side.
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

  // Multiply by alpha, little-endian convention
  function automatic sme_block_t mul_alpha(sme_block_t value);
    return {value[SME_BLOCK_W-2:0], 1'b0} ^ SME_BLOCK_W'(8'h87 & {8{value[SME_BLOCK_W-1]}});
  endfunction

  sme_block_t               tweak_base;
  sme_block_t               tweak_alpha1;
  sme_block_t               tweak_alpha2;
  sme_block_t               tweak_alpha3;

  logic       [DELAY_W-1:0] delay_wr_ptr;
  logic       [DELAY_W-1:0] delay_rd_ptr;
  sme_data_t                rd_tweaks_late;
  sme_data_t                wr_tweaks_late;

  // Tweak encryption on the mask lane
  assign aes_tw.req_valid    = trk.tw_valid;
  assign aes_tw.req_keyid    = trk.tw_keyid;
  assign aes_tw.req_internal = 1'b0;
  assign aes_tw.req_key_sel  = SME_KSEL_TWEAK;
  assign aes_tw.req_data     = SME_BLOCK_W'({trk.tw_line, SME_LINE_OFS_W'(0)});
  assign trk.tw_ready        = aes_tw.req_ready;

  always_comb begin
    aes_tw.req_tag = '0;
    aes_tw.req_tag[SME_TRK_IDX_W-1:0] = trk.tw_entry;
  end

  // Alpha multiples
  assign tweak_base          = aes_tw.rsp_data;
  assign tweak_alpha1        = mul_alpha(tweak_base);
  assign tweak_alpha2        = mul_alpha(tweak_alpha1);
  assign tweak_alpha3        = mul_alpha(tweak_alpha2);

  assign trk.tw_rsp_valid    = aes_tw.rsp_valid;
  assign trk.tw_rsp_entry    = aes_tw.rsp_tag[SME_TRK_IDX_W-1:0];
  assign trk.tw_rsp_tweaks   = {tweak_alpha3, tweak_alpha2, tweak_alpha1, tweak_base};

  // Read decryption
  assign aes_rd.req_valid    = trk.rd_valid;
  assign aes_rd.req_keyid    = trk.rd_keyid;
  assign aes_rd.req_internal = 1'b0;
  assign aes_rd.req_key_sel  = SME_KSEL_DEC;
  assign aes_rd.req_data     = trk.rd_data ^ trk.rd_tweaks;
  assign trk.rd_ready        = aes_rd.req_ready;

  always_comb begin
    aes_rd.req_tag = '0;
    aes_rd.req_tag[SME_TRK_IDX_W-1:0] = trk.rd_entry;
  end

  assign trk.rd_rsp_valid    = aes_rd.rsp_valid;
  assign trk.rd_rsp_entry    = aes_rd.rsp_tag[SME_TRK_IDX_W-1:0];
  assign trk.rd_rsp_data     = aes_rd.rsp_data ^ rd_tweaks_late;

  // Write encryption
  assign aes_wr.req_valid    = trk.wr_valid;
  assign aes_wr.req_keyid    = trk.wr_keyid;
  assign aes_wr.req_internal = 1'b0;
  assign aes_wr.req_key_sel  = SME_KSEL_ENC;
  assign aes_wr.req_data     = trk.wr_data ^ trk.wr_tweaks;
  assign trk.wr_ready        = aes_wr.req_ready;

  always_comb begin
    aes_wr.req_tag = '0;
    aes_wr.req_tag[SME_TRK_IDX_W-1:0] = trk.wr_entry;
  end

  assign trk.wr_rsp_valid = aes_wr.rsp_valid;
  assign trk.wr_rsp_entry = aes_wr.rsp_tag[SME_TRK_IDX_W-1:0];
  assign trk.wr_rsp_data  = aes_wr.rsp_data ^ wr_tweaks_late;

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
      .wr_en  (aes_rd.req_valid && aes_rd.req_ready),
      .wr_addr(delay_wr_ptr),
      .wr_data(trk.rd_tweaks),
      .rd_en  (1'b1),
      .rd_addr(delay_rd_ptr),
      .rd_data(rd_tweaks_late)
  );

  sme_ram_1r1w #(
      .DEPTH(SME_AES_LAT),
      .WIDTH(SME_DATA_W)
  ) u_wr_delay (
      .clk    (clk),
      .wr_en  (aes_wr.req_valid && aes_wr.req_ready),
      .wr_addr(delay_wr_ptr),
      .wr_data(trk.wr_tweaks),
      .rd_en  (1'b1),
      .rd_addr(delay_rd_ptr),
      .rd_data(wr_tweaks_late)
  );

endmodule
