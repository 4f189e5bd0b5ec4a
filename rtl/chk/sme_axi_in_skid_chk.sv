// Assertions bound into every sme_axi_in_skid
module sme_axi_in_skid_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data,
    input logic             spare_valid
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
  a_skid_no_overflow :
  assert property (held <= 2 && (in_ready -> (held != 2)) && (!spare_valid || out_valid));
  a_skid_no_underflow :
  assert property (held == int'(out_valid) + int'(spare_valid));

  // A stalled output holds
  a_skid_stall_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data));

endmodule

bind sme_axi_in_skid sme_axi_in_skid_chk #(
    .WIDTH($bits(ENTRY_T))
) u_skid_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_valid   (in_valid),
    .in_ready   (in_ready),
    .in_data    (in_data),
    .out_valid  (out_valid),
    .out_ready  (out_ready),
    .out_data   (out_data),
    .spare_valid(spare_valid)
);
