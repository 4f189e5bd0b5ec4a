// Request grant of the GHASH unit. One client is granted per clock, combinationally on
// req_valid. Client 0 has the highest priority, but a client that has waited AGE_LIMIT
// cycles turns urgent and urgent clients go first in the same order, so a held request
// waits at most AGE_LIMIT + CLIENTS - 1 cycles.
module sme_ghash_grant #(
    parameter int unsigned CLIENTS   = 4,
    parameter int unsigned AGE_LIMIT = 32
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic [CLIENTS-1:0] req_valid,
    output logic [CLIENTS-1:0] grant
);

  localparam int unsigned AGE_W = $clog2(AGE_LIMIT + 1);
  localparam logic [AGE_W-1:0] AGE_MAX = AGE_W'(AGE_LIMIT);

  logic [CLIENTS-1:0][AGE_W-1:0] age;
  logic [CLIENTS-1:0]            urgent;
  logic [CLIENTS-1:0]            candidates;
  logic [CLIENTS-1:0]            winner;

  // Urgent clients first, then fixed priority
  for (genvar i = 0; i < CLIENTS; i++) begin : g_urgent
    assign urgent[i] = req_valid[i] && (age[i] == AGE_MAX);
  end

  assign candidates = (|urgent) ? urgent : req_valid;

  always_comb begin
    winner = '0;
    for (int unsigned i = 0; i < CLIENTS; i++) begin
      if (candidates[i] && (winner == '0)) begin
        winner[i] = 1'b1;
      end
    end
  end

  // Nothing is granted in reset
  assign grant = rst_n ? winner : '0;

  // Waiting time of each client
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int unsigned i = 0; i < CLIENTS; i++) begin
        if (!req_valid[i] || winner[i]) begin
          age[i] <= '0;
        end else if (age[i] != AGE_MAX) begin
          age[i] <= age[i] + 1'b1;
        end
      end
    end
  end

endmodule
