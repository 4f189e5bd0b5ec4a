// On-chip top of the tree: the versions of the top off-chip level, in flops
module sme_walk_top
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic         [SME_TOP_W-1:0] start_idx,
    output sme_version_t                 start_version,

    input  logic         [SME_TOP_W-1:0] evict_idx,
    input  logic                         evict_bump,
    output sme_version_t                 evict_version
);

  localparam int unsigned HALF_W = SME_VERSION_W / 2;

  sme_version_t                          top          [SME_TOP_VERSIONS];

  // An eviction bump is written a clock late, with the low half of the increment and
  // its carry registered after the read, because the read index comes from the bump
  // answer and a 56-bit increment behind the 64-way read does not fit the clock. Reads
  // in between take the pending version.
  logic                                  pend;
  logic         [         SME_TOP_W-1:0] pend_idx;
  logic         [            HALF_W-1:0] pend_low;
  logic                                  pend_carry;
  logic         [SME_VERSION_W-1:HALF_W] pend_high;
  sme_version_t                          pend_version;

  assign pend_version = {pend_high + HALF_W'(pend_carry), pend_low};

  sme_version_t start_read;
  sme_version_t evict_read;
  assign start_read = (pend && pend_idx == start_idx) ? pend_version : top[start_idx];
  assign evict_read = (pend && pend_idx == evict_idx) ? pend_version : top[evict_idx];
  assign start_version = start_read;
  assign evict_version = evict_read;

  always_ff @(posedge clk) begin
    if (!rst_n) pend <= 1'b0;
    else pend <= evict_bump;
  end

  always_ff @(posedge clk) begin
    pend_idx   <= evict_idx;
    pend_low   <= evict_read[HALF_W-1:0] + 1'b1;
    pend_carry <= &evict_read[HALF_W-1:0];
    pend_high  <= evict_read[SME_VERSION_W-1:HALF_W];
  end

  // A clear drops a pending bump, as it would have cleared the written version
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
        top[t] <= '0;
      end
    end else begin
      if (pend && !clear) top[pend_idx] <= pend_version;
      if (clear) begin
        for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
          top[t] <= '0;
        end
      end
    end
  end

endmodule
