// Formal harness of sme_inc_split against a plain increment of the loaded value
module sme_inc_split_formal #(
    parameter int unsigned WIDTH = 58
) (
    input logic             clk,
    input logic             load,
    input logic [WIDTH-1:0] in_value
);

  logic [WIDTH-1:0] value;
  logic [WIDTH-1:0] value_next;

  sme_inc_split #(
      .WIDTH(WIDTH)
  ) u_inc (
      .clk       (clk),
      .load      (load),
      .in_value  (in_value),
      .value     (value),
      .value_next(value_next)
  );

  // Shadow of the last loaded value, and whether it also stood a clock earlier
  logic             loaded = 1'b0;
  logic             steady = 1'b0;
  logic [WIDTH-1:0] shadow;

  always_ff @(posedge clk) begin
    if (load) begin
      loaded <= 1'b1;
      shadow <= in_value;
    end
    steady <= loaded && !load;
  end

  always_comb begin
    if (loaded) assert (value == shadow);
    if (steady) assert (value_next == shadow + 1'b1);
  end

endmodule
