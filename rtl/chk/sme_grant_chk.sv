// Assertions bound into every sme_grant
module sme_grant_chk #(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned AGE_LIMIT  = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [REQUESTERS-1:0] req_valid,
    input logic [REQUESTERS-1:0] req_grant
);

  localparam int unsigned BOUND = AGE_LIMIT + REQUESTERS - 1;

  // A granted urgent requester can turn urgent again before the last urgent one is served
  // when AGE_LIMIT is below REQUESTERS - 1, and the bound no longer holds
  if (AGE_LIMIT + 1 < REQUESTERS) begin : g_limit
    $error("sme_grant: AGE_LIMIT below REQUESTERS - 1 voids the wait bound");
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  int unsigned waited[REQUESTERS];

  // Cycles each requester has waited without a grant
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (!rst_n || !req_valid[i] || req_grant[i]) begin
        waited[i] <= 0;
      end else begin
        waited[i] <= waited[i] + 1;
      end
    end
  end

  a_grant_one :
  assert property ($onehot0(req_grant) && (req_grant & ~req_valid) == '0);

  // No request waits longer than its age bound
  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester
    a_grant_age_bound :
    assert property (waited[i] <= BOUND);
    a_grant_age_served :
    assert property (req_valid[i] && waited[i] == BOUND |-> req_grant[i]);
  end

endmodule

bind sme_grant sme_grant_chk #(
    .REQUESTERS(REQUESTERS),
    .AGE_LIMIT (AGE_LIMIT)
) u_grant_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .req_valid(req_valid),
    .req_grant(req_grant)
);
