// Carry-less 128 x 128 multiply in two stages, partial products then fold
module sme_ghash_mul
  import sme_pkg::*;
#(
    parameter int unsigned PARTS = 4,
    localparam int unsigned PRODUCT_W = 2 * SME_BLOCK_W - 1
) (
    input  logic                   clk,
    input  logic                   enable,
    input  logic [SME_BLOCK_W-1:0] a,
    input  logic [SME_BLOCK_W-1:0] b,
    output logic [  PRODUCT_W-1:0] product
);

  localparam int unsigned PART_W = SME_BLOCK_W / PARTS;
  localparam int unsigned PARTIAL_W = SME_BLOCK_W + PART_W - 1;

  logic [PARTIAL_W-1:0] partial  [PARTS];
  logic [PARTIAL_W-1:0] partial_q[PARTS];

  // Partial products
  //
  // Each partial is written as a pairwise XOR tree of shifted copies of a, because
  // synthesis keeps the order of an accumulating XOR chain.
  always_comb begin
    logic [PARTIAL_W-1:0] terms[PART_W];

    for (int unsigned k = 0; k < PARTS; k++) begin
      for (int unsigned j = 0; j < PART_W; j++) begin
        terms[j] = (PARTIAL_W'(a) << j) & {PARTIAL_W{b[k*PART_W+j]}};
      end

      for (int unsigned width = PART_W / 2; width >= 1; width = width / 2) begin
        for (int unsigned j = 0; j < width; j++) begin
          terms[j] = terms[2*j] ^ terms[2*j+1];
        end
      end

      partial[k] = terms[0];
    end
  end

  always_ff @(posedge clk) begin
    if (enable) begin
      partial_q <= partial;
    end
  end

  // Fold
  always_comb begin
    logic [PRODUCT_W-1:0] shifted[PARTS];

    for (int unsigned k = 0; k < PARTS; k++) begin
      shifted[k] = PRODUCT_W'(partial_q[k]) << (k * PART_W);
    end

    for (int unsigned width = PARTS / 2; width >= 1; width = width / 2) begin
      for (int unsigned k = 0; k < width; k++) begin
        shifted[k] = shifted[2*k] ^ shifted[2*k+1];
      end
    end

    product = shifted[0];
  end

endmodule
