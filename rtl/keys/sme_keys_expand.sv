// Decryption start key of AES-256, half a round key per clock
module sme_keys_expand
  import sme_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     start,
    input  logic     clear,
    input  sme_key_t key,
    output logic     done,
    output sme_key_t dec_key
);

  localparam int unsigned WORD_W = 32;
  localparam int unsigned WORDS_PER_STEP = 4;
  localparam int unsigned STEP_W = WORDS_PER_STEP * WORD_W;
  // Words w[8] to w[59], four per step
  localparam int unsigned STEPS = 13;
  localparam int unsigned STEP_CNT_W = $clog2(STEPS + 1);

  sme_key_t                  window;
  logic     [STEP_CNT_W-1:0] step;
  logic                      busy;
  logic                      full_round;
  logic     [    WORD_W-1:0] last_word;
  logic     [    WORD_W-1:0] sub_in;
  logic     [    WORD_W-1:0] sub_out;
  logic     [    WORD_W-1:0] temp;
  logic     [           7:0] rcon;
  logic     [    STEP_W-1:0] new_words;

  // The step that adds w[i] with i a multiple of 8 takes RotWord and Rcon
  assign full_round = !step[0];
  assign last_word  = window[SME_KEY_W-1-:WORD_W];
  assign sub_in     = full_round ? {last_word[7:0], last_word[WORD_W-1:8]} : last_word;
  assign rcon       = 8'(1) << step[STEP_CNT_W-1:1];

  for (genvar byte_index = 0; byte_index < 4; byte_index++) begin : g_sbox
    sme_aes_sbox u_sbox (
        .decrypt (1'b0),
        .in_byte (sub_in[8*byte_index+:8]),
        .out_byte(sub_out[8*byte_index+:8])
    );
  end

  assign temp = full_round ? (sub_out ^ {24'd0, rcon}) : sub_out;

  // w[i+3] as a flat XOR so the chain stays short
  assign new_words[0+:WORD_W] = window[0+:WORD_W] ^ temp;
  assign new_words[WORD_W+:WORD_W] = window[0+:WORD_W] ^ window[WORD_W+:WORD_W] ^ temp;
  assign new_words[2*WORD_W+:WORD_W] = window[0+:WORD_W] ^ window[WORD_W+:WORD_W]
      ^ window[2*WORD_W+:WORD_W] ^ temp;
  assign new_words[3*WORD_W+:WORD_W] = window[0+:WORD_W] ^ window[WORD_W+:WORD_W]
      ^ window[2*WORD_W+:WORD_W] ^ window[3*WORD_W+:WORD_W] ^ temp;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window <= '0;
      step   <= '0;
      busy   <= 1'b0;
    end else if (clear) begin
      window <= '0;
      step   <= '0;
      busy   <= 1'b0;
    end else if (start) begin
      window <= key;
      step   <= '0;
      busy   <= 1'b1;
    end else if (busy) begin
      window <= {new_words, window[SME_KEY_W-1:STEP_W]};
      step   <= step + 1'b1;
      busy   <= (step != STEP_CNT_W'(STEPS - 1));
    end
  end

  assign done    = !busy;
  assign dec_key = window;

endmodule
