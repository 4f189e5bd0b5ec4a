// One AES-256 round of a lane group, encrypt or decrypt per operation, plus one key-schedule step.
// The key window holds the round key used here (cur, bits 127:0) and the one before it in
// the operation's order (prev, bits 255:128). Encryption derives round key ROUND+1 forward and
// decryption derives round key 13-ROUND backward, so the next stage again finds its key in cur.
// The direction comes in SELECT_COPIES copies, one per byte of each block and one for the key
// step, and each copy is registered on its own for the next stage. A byte's copy drives only
// that byte's row shift, S-box, key addition and column mix output, which keeps its fanout small.
module sme_aes_round
  import sme_pkg::*;
#(
    parameter  int unsigned ROUND         = 1,
    parameter  int unsigned BLOCKS        = 1,
    parameter  int unsigned SIDE_W        = 1,
    localparam int unsigned BYTES         = SME_BLOCK_W / 8,
    localparam int unsigned SELECT_COPIES = BYTES * BLOCKS + 1
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic     [     SELECT_COPIES-1:0] in_decrypt,
    input  logic     [            SIDE_W-1:0] in_side,
    input  logic     [BLOCKS*SME_BLOCK_W-1:0] in_state,
    // The last round has no key step and reads only the current round key
    /* verilator lint_off UNUSEDSIGNAL */
    input  sme_key_t                          in_window,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              out_valid,
    output logic     [     SELECT_COPIES-1:0] out_decrypt,
    output logic     [            SIDE_W-1:0] out_side,
    output logic     [BLOCKS*SME_BLOCK_W-1:0] out_state,
    output sme_key_t                          out_window
);

  localparam int unsigned COLUMNS = SME_BLOCK_W / 32;
  localparam int unsigned KEY_COPY = BYTES * BLOCKS;
  localparam bit LAST = (ROUND == SME_AES_ROUNDS);
  localparam bit ROTATE = (ROUND % 2) == 1;
  localparam logic [7:0][7:0] RCON = {8'h80, 8'h40, 8'h20, 8'h10, 8'h08, 8'h04, 8'h02, 8'h01};
  localparam logic [7:0] RCON_ENC = ROTATE ? RCON[(ROUND-1)/2] : 8'h00;
  localparam logic [7:0] RCON_DEC = ROTATE ? RCON[(SME_AES_ROUNDS-ROUND)/2] : 8'h00;

  function automatic logic [7:0] xtime(input logic [7:0] value);
    return {value[6:0], 1'b0} ^ (value[7] ? 8'h1b : 8'h00);
  endfunction

  function automatic logic [31:0] mix_column(input logic [31:0] column);
    logic [7:0] a0, a1, a2, a3;
    {a3, a2, a1, a0} = column;
    return {
      xtime(a3) ^ xtime(a0) ^ a0 ^ a1 ^ a2,
      xtime(a2) ^ xtime(a3) ^ a3 ^ a0 ^ a1,
      xtime(a1) ^ xtime(a2) ^ a2 ^ a3 ^ a0,
      xtime(a0) ^ xtime(a1) ^ a1 ^ a2 ^ a3
    };
  endfunction

  // InvMixColumns is MixColumns after this map (rows 05 00 04 00, rotated)
  function automatic logic [31:0] inv_premix_column(input logic [31:0] column);
    logic [7:0] a0, a1, a2, a3;
    logic [7:0] even4, odd4;
    {a3, a2, a1, a0} = column;
    even4 = xtime(xtime(a0 ^ a2));
    odd4 = xtime(xtime(a1 ^ a3));
    return {a3 ^ odd4, a2 ^ even4, a1 ^ odd4, a0 ^ even4};
  endfunction

  logic     [BLOCKS*SME_BLOCK_W-1:0] sub_state;
  logic     [BLOCKS*SME_BLOCK_W-1:0] next_state;
  logic     [       SME_BLOCK_W-1:0] round_key;
  sme_key_t                          next_window;

  assign round_key = in_window[SME_BLOCK_W-1:0];

  // ShiftRows or InvShiftRows, then SubBytes or InvSubBytes
  for (genvar b = 0; b < BLOCKS; b++) begin : g_block
    for (genvar k = 0; k < BYTES; k++) begin : g_byte
      localparam int unsigned ROW = k % 4;
      localparam int unsigned COL = k / 4;
      localparam int unsigned FROM_ENC = b * BYTES + ROW + 4 * ((COL + ROW) % 4);
      localparam int unsigned FROM_DEC = b * BYTES + ROW + 4 * ((COL + 4 - ROW) % 4);
      localparam int unsigned COPY = b * BYTES + k;
      logic [7:0] shifted;

      assign shifted = in_decrypt[COPY] ? in_state[FROM_DEC*8+:8] : in_state[FROM_ENC*8+:8];

      sme_aes_sbox u_sbox (
          .decrypt (in_decrypt[COPY]),
          .in_byte (shifted),
          .out_byte(sub_state[(b*BYTES+k)*8+:8])
      );
    end

    // Encrypt adds the key after MixColumns, decrypt before InvMixColumns
    logic [SME_BLOCK_W-1:0] substituted;

    assign substituted = sub_state[b*SME_BLOCK_W+:SME_BLOCK_W];

    if (LAST) begin : g_last
      assign next_state[b*SME_BLOCK_W+:SME_BLOCK_W] = substituted ^ round_key;
    end else begin : g_mix
      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        logic [ 3:0] decrypt;
        logic [31:0] column_key;
        logic [31:0] keyed;
        logic [31:0] premixed;
        logic [31:0] column;
        logic [31:0] mixed;

        assign decrypt = in_decrypt[b*BYTES+c*4+:4];
        assign column_key = round_key[c*32+:32];
        assign premixed = inv_premix_column(keyed);
        assign mixed = mix_column(column);

        // Each byte of the column takes the select copy of its own byte
        for (genvar j = 0; j < 4; j++) begin : g_row
          assign keyed[j*8+:8] = substituted[c*32+j*8+:8] ^ (decrypt[j] ? column_key[j*8+:8] : '0);
          assign column[j*8+:8] = decrypt[j] ? premixed[j*8+:8] : keyed[j*8+:8];
          assign next_state[b*SME_BLOCK_W+c*32+j*8+:8] =
              mixed[j*8+:8] ^ (decrypt[j] ? '0 : column_key[j*8+:8]);
        end
      end
    end
  end

  // Key-schedule step
  if (LAST) begin : g_no_step
    assign next_window = '0;
  end else begin : g_step
    logic [3:0][31:0] cur;
    logic [3:0][31:0] prev;
    logic [3:0][31:0] fresh;
    logic [31:0] sub_input;
    logic [31:0] sub_word;
    logic [31:0] head;
    logic [7:0] rcon;
    logic decrypt;

    assign decrypt = in_decrypt[KEY_COPY];
    assign {prev, cur} = in_window;
    assign sub_input = ROTATE ? {cur[3][7:0], cur[3][31:8]} : cur[3];
    assign rcon = decrypt ? RCON_DEC : RCON_ENC;

    for (genvar k = 0; k < 4; k++) begin : g_key_sbox
      sme_aes_sbox u_sbox (
          .decrypt (1'b0),
          .in_byte (sub_input[k*8+:8]),
          .out_byte(sub_word[k*8+:8])
      );
    end

    // Forward each new word also takes the one before it, backward only old words are needed
    assign head = prev[0] ^ sub_word ^ {24'h0, rcon};
    assign fresh[0] = head;
    assign fresh[1] = prev[1] ^ (decrypt ? prev[0] : head);
    assign fresh[2] = prev[2] ^ prev[1] ^ (decrypt ? '0 : head);
    assign fresh[3] = prev[3] ^ prev[2] ^ (decrypt ? '0 : prev[1] ^ head);

    assign next_window = {cur, fresh};
  end

  // Stage registers, only the valid bit is reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= in_valid;
    end
  end

  for (genvar g = 0; g < SELECT_COPIES; g++) begin : g_select
    sme_aes_select_copy u_select (
        .clk        (clk),
        .in_decrypt (in_decrypt[g]),
        .out_decrypt(out_decrypt[g])
    );
  end

  always_ff @(posedge clk) begin
    out_side   <= in_side;
    out_state  <= next_state;
    out_window <= next_window;
  end

endmodule
