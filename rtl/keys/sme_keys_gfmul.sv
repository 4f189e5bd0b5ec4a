// Serial GF(2^128) multiplier in GCM bit order, one byte of b per clock
module sme_keys_gfmul
  import sme_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  logic       start,
    input  logic       clear,
    input  sme_block_t a,
    input  sme_block_t b,
    output logic       done,
    output sme_block_t product
);

  localparam int unsigned DIGIT_W = 8;
  localparam int unsigned DIGITS = SME_BLOCK_W / DIGIT_W;
  localparam int unsigned COUNT_W = $clog2(DIGITS);
  localparam int unsigned BLOCK_BYTES = SME_BLOCK_W / 8;
  localparam sme_block_t GCM_R = {8'he1, 120'd0};

  sme_block_t               z;
  sme_block_t               v;
  sme_block_t               y;
  sme_block_t               z_next;
  sme_block_t               v_next;
  logic       [COUNT_W-1:0] count;
  logic                     busy;

  // Bus order keeps byte 0 in the low bits, GCM wants it at the top
  function automatic sme_block_t byte_swap(sme_block_t value);
    sme_block_t swapped;
    for (int byte_index = 0; byte_index < BLOCK_BYTES; byte_index++) begin
      swapped[8*byte_index+:8] = value[8*(BLOCK_BYTES-1-byte_index)+:8];
    end
    return swapped;
  endfunction

  // One digit of SP 800-38D Algorithm 1
  always_comb begin
    z_next = z;
    v_next = v;
    for (int bit_index = 0; bit_index < DIGIT_W; bit_index++) begin
      if (y[SME_BLOCK_W-1-bit_index]) begin
        z_next = z_next ^ v_next;
      end
      v_next = {1'b0, v_next[SME_BLOCK_W-1:1]} ^ (v_next[0] ? GCM_R : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      z     <= '0;
      v     <= '0;
      y     <= '0;
      count <= '0;
      busy  <= 1'b0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (clear) begin
        z     <= '0;
        v     <= '0;
        y     <= '0;
        count <= '0;
        busy  <= 1'b0;
      end else if (start) begin
        z     <= '0;
        v     <= byte_swap(a);
        y     <= byte_swap(b);
        count <= '0;
        busy  <= 1'b1;
      end else if (busy) begin
        z     <= z_next;
        v     <= v_next;
        y     <= {y[SME_BLOCK_W-DIGIT_W-1:0], DIGIT_W'(0)};
        count <= count + 1'b1;
        if (count == COUNT_W'(DIGITS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  assign product = byte_swap(z);

endmodule
