// Metadata cache side of the build invalidation while the engine has no metadata cache: there
// is nothing to drain, so done follows req by one clock
module sme_inval_idle (
    input logic clk,
    input logic rst_n,

    sme_inval_if.cache inval
);

  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done_q <= 1'b0;
    end else begin
      done_q <= inval.req && !done_q;
    end
  end

  assign inval.done = done_q;

endmodule
