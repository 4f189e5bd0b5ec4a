// Formal harness of sme_grant
module sme_grant_formal #(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned AGE_LIMIT  = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] req_valid
);

  localparam int unsigned BOUND = AGE_LIMIT + REQUESTERS - 1;
  localparam int unsigned WAIT_W = $clog2(BOUND + 2);

  logic [REQUESTERS-1:0] req_grant;

  sme_grant #(
      .REQUESTERS(REQUESTERS),
      .AGE_LIMIT (AGE_LIMIT)
  ) u_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_grant(req_grant)
  );

  logic                              started = 1'b0;
  logic [REQUESTERS-1:0][WAIT_W-1:0] waited;

  // Start from reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Cycles each requester has waited without a grant
  always_ff @(posedge clk) begin
    started <= 1'b1;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (!rst_n || !req_valid[i] || req_grant[i]) begin
        waited[i] <= '0;
      end else if (waited[i] != '1) begin
        waited[i] <= waited[i] + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert ((req_grant & (req_grant - 1'b1)) == '0);
      assert ((req_grant & ~req_valid) == '0);

      // No request waits longer than its age bound
      for (int unsigned i = 0; i < REQUESTERS; i++) begin
        assert (waited[i] <= WAIT_W'(BOUND));
        if (req_valid[i] && waited[i] == WAIT_W'(BOUND)) assert (req_grant[i]);
      end
    end
  end

endmodule
