// Register with an increment formed over two clocks. The low half's carry is registered
// with the value and the high half is summed a clock later, because a 56- or 58-bit carry
// chain does not fit one clock. The sum is right two clocks after a load.
module sme_inc_split #(
    parameter int unsigned WIDTH = 58
) (
    input  logic             clk,
    input  logic             load,
    input  logic [WIDTH-1:0] in_value,
    output logic [WIDTH-1:0] value,
    output logic [WIDTH-1:0] value_next
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic carry_q;

  // Value and low carry
  always_ff @(posedge clk) begin
    if (load) begin
      value   <= in_value;
      carry_q <= &in_value[LOW_W-1:0];
    end
  end

  // Halves of the sum
  always_ff @(posedge clk) begin
    value_next[LOW_W-1:0] <= value[LOW_W-1:0] + 1'b1;
    value_next[WIDTH-1:LOW_W] <= value[WIDTH-1:LOW_W] + HIGH_W'(carry_q);
  end

endmodule
