// Assertions on bank C's counter-line prefetch, bound into sme_mcache
module sme_mcache_pf_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pf_issue,
    input logic                       pf_drop,
    input logic       [    CNT_W-1:0] avail,
    input sme_level_t                 levels,
    input logic       [SME_WALKS-1:0] walk_busy,
    input logic                       build_pending,
    input logic                       building,
    input logic                       internal_pending,
    input logic                       lockdown
);

  logic [2:0] walks_free;
  always_comb begin
    walks_free = '0;
    for (int unsigned w = 0; w < SME_DEMAND_WALKS; w++) begin
      walks_free = walks_free + 3'(!walk_busy[w]);
    end
  end

  // Room left after a prefetch: one demand walk slot and the walk reserve
  a_pf_walk_slot :
  assert property (@(posedge clk) disable iff (!rst_n) pf_issue |-> walks_free >= 3'd2);

  a_pf_reserve :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_issue |-> {1'b0, avail} >= (CNT_W + 1)'(levels) + (CNT_W + 1)'(1 + SME_MSHRS_WALK));

  // Never while a build or an internal-key commit is pending, or in lockdown
  a_pf_no_build :
  assert property (@(posedge clk) disable iff (!rst_n)
      pf_issue |-> !build_pending && !building && !internal_pending && !lockdown);

  a_pf_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n) !(pf_issue && pf_drop));

endmodule

bind sme_mcache sme_mcache_pf_chk u_pf_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .pf_issue        (c_pf_issue),
    .pf_drop         (c_pf_drop),
    .avail           (mc_avail),
    .levels          (geom.levels),
    .walk_busy       (walk_busy),
    .build_pending   (inval.req),
    .building        (cfg.cfg.building),
    .internal_pending(keyctl.internal_pending),
    .lockdown        (cfg.cfg.lockdown)
);
