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

  sme_version_t top[SME_TOP_VERSIONS];

  assign start_version = top[start_idx];
  assign evict_version = top[evict_idx];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
        top[t] <= '0;
      end
    end else begin
      if (clear) begin
        for (int unsigned t = 0; t < SME_TOP_VERSIONS; t++) begin
          top[t] <= '0;
        end
      end
      if (evict_bump) top[evict_idx] <= sme_version_next(top[evict_idx]);
    end
  end

endmodule
