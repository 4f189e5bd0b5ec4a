// One-entry skid buffer. A request passes straight through while the buffer is empty, and
// in_ready is a flop that closes while it is full.
module sme_skid #(
    parameter int unsigned WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             full;
  logic [WIDTH-1:0] held;
  logic             push;
  logic             full_next;

  assign push      = in_valid && in_ready;
  assign out_valid = full || push;
  assign out_data  = full ? held : in_data;
  assign full_next = out_valid && !out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full     <= 1'b0;
      in_ready <= 1'b0;
    end else begin
      full     <= full_next;
      in_ready <= enable && !full_next;
    end
  end

  always_ff @(posedge clk) begin
    if (push && !out_ready) begin
      held <= in_data;
    end
  end

endmodule
