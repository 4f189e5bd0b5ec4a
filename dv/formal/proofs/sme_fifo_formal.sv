// Formal harness of sme_fifo
module sme_fifo_formal #(
    parameter  int unsigned WIDTH = 4,
    parameter  int unsigned DEPTH = 3,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  logic             in_ready;
  logic             out_valid;
  logic [WIDTH-1:0] out_data;
  logic [CNT_W-1:0] count;

  sme_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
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

  logic             push;
  logic             pop;
  logic             started = 1'b0;
  logic [CNT_W-1:0] held;
  logic             tracking;
  logic [CNT_W-1:0] ahead;
  logic [WIDTH-1:0] token;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start from reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Shadow occupancy and one tracked entry
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      held     <= '0;
      tracking <= 1'b0;
    end else begin
      held <= held + CNT_W'(push) - CNT_W'(pop);
      if (tracking && pop) begin
        if (ahead == '0) tracking <= 1'b0;
        ahead <= ahead - 1'b1;
      end
      if (!tracking && push && pick) begin
        tracking <= 1'b1;
        ahead    <= held - CNT_W'(pop);
        token    <= in_data;
      end
    end
  end

  always_comb begin
    if (started) begin
      // No overflow or underflow
      assert (held <= CNT_W'(DEPTH));
      assert (count == held);
      assert (in_ready == (held != CNT_W'(DEPTH)));
      assert (out_valid == (held != '0));

      // The tracked entry is inside and leaves in its turn with its data
      if (tracking) assert (ahead < held);
      if (rst_n && tracking && pop && ahead == '0) assert (out_data == token);

      // Induction helpers
      assert (u_fifo.wr_ptr == PTR_W'((int'(u_fifo.rd_ptr) + int'(count)) % DEPTH));
      if (tracking) assert (u_fifo.mem[PTR_W'((int'(u_fifo.rd_ptr)+int'(ahead))%DEPTH)] == token);
    end
  end

endmodule
