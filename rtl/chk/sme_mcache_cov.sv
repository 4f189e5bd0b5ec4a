// Cover points of bank C, read back from the coverage data as functional bins
module sme_mcache_cov
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                          rsp_valid,
    input logic                          rsp_fail,
    input logic                          rsp_overflow,
    input logic                          wait_append,
    input logic          [          5:0] wait_list,
    input logic                          alloc,
    input logic                          dep,
    input logic                          start_valid,
    input sme_level_t                    start_levels,
    input sme_anchor_e                   start_anchor,
    input logic                          install,
    input logic                          wb_alloc,
    input sme_level_t                    wb_alloc_level,
    input logic                          bump_rsp_valid,
    input sme_bump_e                     bump_rsp_status,
    input logic                          mshr_bump,
    input logic                          wb_bump,
    input logic                          pin_enable,
    input logic                          unpin_valid,
    input logic          [SME_WALKS-1:0] walk_busy,
    input sme_wb_state_e                 wb_state       [SME_WB]
);

  default clocking @(posedge clk);
  endclocking

  // Lookups
  c_way_hit :
  cover property (disable iff (!rst_n) rsp_valid && !rsp_fail);
  c_mshr_hit :
  cover property (disable iff (!rst_n) wait_append && int'(wait_list) < SME_MSHRS && !alloc);
  c_wb_hit :
  cover property (disable iff (!rst_n) wait_append && int'(wait_list) >= SME_MSHRS &&
      int'(wait_list) < SME_MSHRS + SME_WB);
  c_retry :
  cover property (disable iff (!rst_n) wait_append && int'(wait_list) == SME_MSHRS + SME_WB);

  // Walk starts and their anchors
  c_walk_start :
  cover property (disable iff (!rst_n) start_valid);
  c_walk_merge :
  cover property (disable iff (!rst_n) dep);
  c_anchor_way :
  cover property (disable iff (!rst_n) start_valid && start_anchor == SME_ANCHOR_WAY);
  c_anchor_mshr :
  cover property (disable iff (!rst_n) start_valid && start_anchor == SME_ANCHOR_MSHR);
  c_anchor_top :
  cover property (disable iff (!rst_n) start_valid && start_anchor == SME_ANCHOR_TOP);

  // The covers of a generate loop would share one coverage point, so each level has its own
  c_anchor_level1 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(1));
  c_anchor_level2 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(2));
  c_anchor_level3 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(3));
  c_anchor_level4 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(4));
  c_anchor_level5 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(5));
  c_anchor_level6 :
  cover property (disable iff (!rst_n) start_valid && start_levels == sme_level_t'(6));

  // Dirty victims by level, and the parent bumps of their eviction walks
  c_evict_level0 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(0));
  c_evict_level1 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(1));
  c_evict_level2 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(2));
  c_evict_level3 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(3));
  c_evict_level4 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(4));
  c_evict_level5 :
  cover property (disable iff (!rst_n) install && wb_alloc && wb_alloc_level == sme_level_t'(5));
  c_bump_way :
  cover property (disable iff (!rst_n) bump_rsp_valid && bump_rsp_status == SME_BUMP_OK &&
                  !mshr_bump && !wb_bump);
  c_bump_mshr :
  cover property (disable iff (!rst_n) mshr_bump);
  c_bump_wb :
  cover property (disable iff (!rst_n) wb_bump);
  c_bump_top :
  cover property (disable iff (!rst_n) bump_rsp_valid && bump_rsp_status == SME_BUMP_TOP);
  c_bump_wait :
  cover property (disable iff (!rst_n) bump_rsp_valid && bump_rsp_status == SME_BUMP_WAIT);

  // Counter lines held for re-encryption
  c_pin :
  cover property (disable iff (!rst_n) pin_enable && rsp_valid && rsp_overflow);
  c_unpin :
  cover property (disable iff (!rst_n) unpin_valid);

  // Work caught by a reset. The flags sample every clock, so they need no reset.
  logic evict_walk;
  logic walk_before_reset;
  logic evict_before_reset;

  always_comb begin
    evict_walk = 1'b0;
    for (int unsigned entry = 0; entry < SME_WB; entry++) begin
      if (wb_state[entry] == SME_WB_WALKING) evict_walk = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    walk_before_reset  <= rst_n && (walk_busy != '0);
    evict_before_reset <= rst_n && evict_walk;
  end

  c_reset_walk :
  cover property (walk_before_reset && !rst_n);
  c_reset_evict :
  cover property (evict_before_reset && !rst_n);

endmodule

bind sme_mcache_bankc sme_mcache_cov u_mcache_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .rsp_valid      (rsp_valid),
    .rsp_fail       (rsp_fail),
    .rsp_overflow   (rsp_overflow),
    .wait_append    (wait_append),
    .wait_list      (wait_list),
    .alloc          (alloc),
    .dep            (dep),
    .start_valid    (start_valid),
    .start_levels   (start_levels),
    .start_anchor   (start_anchor),
    .install        (install),
    .wb_alloc       (wb_alloc),
    .wb_alloc_level (wb_alloc_level),
    .bump_rsp_valid (bump_rsp_valid),
    .bump_rsp_status(bump_rsp_status),
    .mshr_bump      (mshr_bump),
    .wb_bump        (wb_bump),
    .pin_enable     (pin_enable),
    .unpin_valid    (unpin_valid),
    .walk_busy      (walk_busy),
    .wb_state       (wb_state)
);
