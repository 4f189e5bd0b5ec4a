// Formal harness of sme_axi_in_skid
module sme_axi_in_skid_formal #(
    parameter int unsigned WIDTH = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             enable,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             pick
);

  typedef logic [WIDTH-1:0] entry_t;

  logic   in_ready;
  logic   out_valid;
  entry_t out_data;
  logic   spare_valid;
  entry_t spare_data;

  sme_axi_in_skid #(
      .ENTRY_T(entry_t)
  ) u_skid (
      .clk        (clk),
      .rst_n      (rst_n),
      .enable     (enable),
      .in_valid   (in_valid),
      .in_ready   (in_ready),
      .in_data    (in_data),
      .out_valid  (out_valid),
      .out_ready  (out_ready),
      .out_data   (out_data),
      .spare_valid(spare_valid),
      .spare_data (spare_data)
  );

  logic         push;
  logic         pop;
  logic         started = 1'b0;
  logic   [1:0] held;
  logic         tracking;
  logic   [1:0] ahead;
  entry_t       token;
  logic         stalled;
  entry_t       stalled_data;
  logic         enable_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Start from reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Shadow occupancy, one tracked entry and the stalled output
  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n) begin
      held     <= '0;
      tracking <= 1'b0;
      stalled  <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      enable_q     <= enable;
      held         <= held + 2'(push) - 2'(pop);
      stalled      <= out_valid && !out_ready;
      stalled_data <= out_data;
      if (tracking && pop) begin
        if (ahead == '0) tracking <= 1'b0;
        ahead <= ahead - 1'b1;
      end
      if (!tracking && push && pick) begin
        tracking <= 1'b1;
        ahead    <= held - 2'(pop);
        token    <= in_data;
      end
    end
  end

  always_comb begin
    if (started) begin
      // No overflow or underflow
      assert (held <= 2'd2);
      assert (held == 2'(out_valid) + 2'(spare_valid));
      assert (in_ready == (enable_q && held != 2'd2));
      assert (!spare_valid || out_valid);

      // A stalled output holds its entry
      if (rst_n && stalled) assert (out_valid && out_data == stalled_data);

      // The tracked entry is inside and leaves in its turn with its data
      if (tracking) assert (ahead < held);
      if (rst_n && tracking && pop && ahead == '0) assert (out_data == token);
    end
  end

endmodule
