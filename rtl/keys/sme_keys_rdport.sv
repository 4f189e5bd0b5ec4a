// One key material read port with its own copy of the key RAMs
module sme_keys_rdport
  import sme_pkg::*;
#(
    parameter  int unsigned NUM_KEYS = 128,
    localparam int unsigned KIDX_W   = $clog2(NUM_KEYS)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  wr_en,
    input logic     [KIDX_W-1:0] wr_addr,
    input sme_key_t              wr_data_key,
    input sme_key_t              wr_dec_key,
    input sme_key_t              wr_tweak_key,
    input sme_key_t              internal_key,

    sme_keyrd_if.owner rd
);

  logic         in_range;
  logic         lookup;
  logic         in_range_q;
  logic         internal_q;
  sme_key_sel_e key_sel_q;
  sme_key_t     data_key;
  sme_key_t     dec_key;
  sme_key_t     tweak_key;

  if (NUM_KEYS == SME_MAX_KEYS) begin : g_full_range
    assign in_range = 1'b1;
  end else begin : g_part_range
    assign in_range = (rd.keyid < SME_KEYID_W'(NUM_KEYS));
  end

  assign lookup = rd.valid && !rd.internal && in_range;

  sme_ram_1r1w #(
      .DEPTH(NUM_KEYS),
      .WIDTH(SME_KEY_W)
  ) u_data_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data_key),
      .rd_en  (lookup && (rd.key_sel == SME_KSEL_ENC)),
      .rd_addr(rd.keyid[KIDX_W-1:0]),
      .rd_data(data_key)
  );

  sme_ram_1r1w #(
      .DEPTH(NUM_KEYS),
      .WIDTH(SME_KEY_W)
  ) u_dec_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_dec_key),
      .rd_en  (lookup && (rd.key_sel == SME_KSEL_DEC)),
      .rd_addr(rd.keyid[KIDX_W-1:0]),
      .rd_data(dec_key)
  );

  sme_ram_1r1w #(
      .DEPTH(NUM_KEYS),
      .WIDTH(SME_KEY_W)
  ) u_tweak_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_tweak_key),
      .rd_en  (lookup && (rd.key_sel == SME_KSEL_TWEAK)),
      .rd_addr(rd.keyid[KIDX_W-1:0]),
      .rd_data(tweak_key)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_range_q <= 1'b0;
      internal_q <= 1'b0;
      key_sel_q  <= SME_KSEL_ENC;
    end else if (rd.valid) begin
      in_range_q <= in_range;
      internal_q <= rd.internal;
      key_sel_q  <= rd.key_sel;
    end
  end

  // The internal key exists only as an encryption key, so key_sel is ignored for it
  always_comb begin
    rd.key = '0;
    if (internal_q) begin
      rd.key = internal_key;
    end else if (in_range_q) begin
      case (key_sel_q)
        SME_KSEL_ENC:   rd.key = data_key;
        SME_KSEL_DEC:   rd.key = dec_key;
        SME_KSEL_TWEAK: rd.key = tweak_key;
        default:        rd.key = '0;
      endcase
    end
  end

endmodule
