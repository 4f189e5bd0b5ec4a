// Pipeline of a lane group: BLOCKS blocks under one key and direction, one round per stage.
// The request is registered in the grant cycle, the key table answers one cycle later and the
// initial key addition runs on that answer. Fourteen round stages follow, each carrying the
// operation's key window and deriving the next round key, so no round key is ever stored.
module sme_aes_lane
  import sme_pkg::*;
#(
    parameter int unsigned BLOCKS = 1,
    parameter int unsigned SIDE_W = 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_decrypt,
    input  logic     [            SIDE_W-1:0] in_side,
    input  logic     [BLOCKS*SME_BLOCK_W-1:0] in_data,
    input  sme_key_t                          key,
    output logic                              out_valid,
    output logic     [            SIDE_W-1:0] out_side,
    output logic     [BLOCKS*SME_BLOCK_W-1:0] out_data
);

  localparam int unsigned STATE_W = BLOCKS * SME_BLOCK_W;
  localparam int unsigned BYTES = SME_BLOCK_W / 8;
  localparam int unsigned SELECT_COPIES = BYTES * BLOCKS + 1;

  logic                         load_valid;
  logic                         load_decrypt;
  logic     [       SIDE_W-1:0] load_side;
  logic     [      STATE_W-1:0] load_data;

  logic     [  SME_BLOCK_W-1:0] first_key;
  logic     [  SME_BLOCK_W-1:0] second_key;

  logic                         stage_valid  [SME_AES_ROUNDS+1];
  logic     [SELECT_COPIES-1:0] stage_decrypt[SME_AES_ROUNDS+1];
  logic     [       SIDE_W-1:0] stage_side   [SME_AES_ROUNDS+1];
  logic     [      STATE_W-1:0] stage_state  [SME_AES_ROUNDS+1];
  sme_key_t                     stage_window [SME_AES_ROUNDS+1];

  // Request register, the key read is in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_valid <= 1'b0;
    end else begin
      load_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    load_decrypt <= in_decrypt;
    load_side    <= in_side;
    load_data    <= in_data;
  end

  // Initial key addition. Encryption starts with round key 0 (first half of the cipher key)
  // and decryption with round key 14 (second half of the start key). The other half becomes
  // the current round key of the window.
  assign first_key  = load_decrypt ? key[SME_KEY_W-1:SME_BLOCK_W] : key[SME_BLOCK_W-1:0];
  assign second_key = load_decrypt ? key[SME_BLOCK_W-1:0] : key[SME_KEY_W-1:SME_BLOCK_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= load_valid;
    end
  end

  for (genvar g = 0; g < SELECT_COPIES; g++) begin : g_select
    sme_aes_select_copy u_select (
        .clk        (clk),
        .in_decrypt (load_decrypt),
        .out_decrypt(stage_decrypt[0][g])
    );
  end

  always_ff @(posedge clk) begin
    stage_side[0]   <= load_side;
    stage_state[0]  <= load_data ^ {BLOCKS{first_key}};
    stage_window[0] <= {first_key, second_key};
  end

  // Round stages
  for (genvar r = 1; r <= SME_AES_ROUNDS; r++) begin : g_round
    sme_aes_round #(
        .ROUND (r),
        .BLOCKS(BLOCKS),
        .SIDE_W(SIDE_W)
    ) u_round (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (stage_valid[r-1]),
        .in_decrypt (stage_decrypt[r-1]),
        .in_side    (stage_side[r-1]),
        .in_state   (stage_state[r-1]),
        .in_window  (stage_window[r-1]),
        .out_valid  (stage_valid[r]),
        .out_decrypt(stage_decrypt[r]),
        .out_side   (stage_side[r]),
        .out_state  (stage_state[r]),
        .out_window (stage_window[r])
    );
  end

  assign out_valid = stage_valid[SME_AES_ROUNDS];
  assign out_side  = stage_side[SME_AES_ROUNDS];
  assign out_data  = stage_state[SME_AES_ROUNDS];

endmodule
