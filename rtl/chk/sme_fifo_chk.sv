// Assertions bound into every sme_fifo
module sme_fifo_chk #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 4,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic [CNT_W-1:0] count
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned held;

  sme_order_chk #(
      .WIDTH(WIDTH)
  ) u_order (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .held     (held)
  );

  // No overflow or underflow
  a_fifo_no_overflow :
  assert property (int'(count) == held && held <= DEPTH && in_ready == (held != DEPTH));
  a_fifo_no_underflow :
  assert property (out_valid == (held != 0));

endmodule

bind sme_fifo sme_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
