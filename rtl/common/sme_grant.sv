// Age-bounded priority grant, one requester per clock and combinational on req_valid.
// Requester 0 has the highest priority. A requester that has waited AGE_LIMIT cycles turns
// urgent, and urgent requesters go first in the same order, so a held request waits at most
// AGE_LIMIT + REQUESTERS - 1 cycles.
module sme_grant #(
    parameter int unsigned REQUESTERS = 4,
    parameter int unsigned AGE_LIMIT  = 32
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [REQUESTERS-1:0] req_valid,
    output logic [REQUESTERS-1:0] req_grant
);

  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(AGE_LIMIT);

  logic [REQUESTERS-1:0][AGE_W-1:0] age;
  logic [REQUESTERS-1:0] urgent;
  logic [REQUESTERS-1:0] candidates;
  logic [REQUESTERS-1:0] grant;

  // Urgent requesters first, then fixed priority
  for (genvar i = 0; i < REQUESTERS; i++) begin : g_urgent
    assign urgent[i] = req_valid[i] && (age[i] == AGE_MAX);
  end

  assign candidates = (|urgent) ? urgent : req_valid;

  always_comb begin
    grant = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (candidates[i] && grant == '0) begin
        grant[i] = 1'b1;
      end
    end
  end

  // Nothing is granted in reset
  assign req_grant = rst_n ? grant : '0;

  // Waiting time of each requester
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int unsigned i = 0; i < REQUESTERS; i++) begin
        if (!req_valid[i] || grant[i]) begin
          age[i] <= '0;
        end else if (age[i] != AGE_MAX) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

endmodule
