// Assertions bound into sme_walk
module sme_walk_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_walk_if.walk    walk,
    sme_dram_if.client  dram,
    sme_log_if.src      log,
    sme_ghash_if.client ghash,

    input logic [                5:0] aes_inflight,
    input logic [                5:0] mq_count,
    input logic                       aes_rsp_valid,
    input logic                       ev_busy,
    input logic [SME_EVICT_WALKS-1:0] ev_holder_busy,

    input logic mac_log_push,
    input logic mac_log_room,
    input logic evict_log_push,
    input logic evict_log_room,
    input logic walk_log_push,
    input logic walk_log_room,

    input logic                             aes_grant,
    input logic       [SME_EVICT_WALKS-1:0] lane_grant,
    input logic                             lane_tag,
    input sme_level_t                       lane_level,
    input logic                             join_ok,
    input logic       [    SME_EVICT_W-1:0] evict_take
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Mask queue: every lane result has a place
  a_mask_room :
  assert property (aes_inflight + mq_count <= 6'd32);
  a_mask_rsp_owed :
  assert property (aes_rsp_valid |-> aes_inflight != '0);

  // A chain is verified only once fetched, and installed only once verified
  a_verify_fetched :
  assert property ((walk.mshr_verify & ~walk.mshr_arrived) == '0);
  a_verify_or_fail :
  assert property ((walk.mshr_verify & walk.mshr_fail) == '0);
  a_verify_clean :
  assert property ((walk.mshr_verify & walk.mshr_poison) == '0);
  a_install_verified :
  assert property (walk.install_valid |-> walk.mshr_verified[walk.install_mshr]);

  // An error response without poison is marked on a failed fill only
  a_read_error_failed :
  assert property ((walk.mshr_read_error & ~walk.mshr_poison) == '0);

  // Eviction walk: requests only while it runs, DRAM requests stable until taken
  a_bump_busy :
  assert property (walk.bump_valid |-> ev_busy);
  a_tag_busy :
  assert property (walk.wb_tag_valid |-> ev_busy);
  a_ar_stable :
  assert property (dram.ar_valid && !dram.ar_ready |=> dram.ar_valid && $stable(
      dram.ar_idx
  ) && $stable(
      dram.ar_line
  ));
  a_w_stable :
  assert property (dram.w_valid && !dram.w_ready |=> dram.w_valid && $stable(
      dram.w_idx
  ) && $stable(
      dram.w_data
  ));

  // A GHASH request waiting for its grant holds still
  a_ghash_hold :
  assert property (ghash.req_valid && !ghash.req_ready |=> ghash.req_valid && $stable(
      {ghash.req_line, ghash.req_data, ghash.req_mask, ghash.req_expect, ghash.req_entry}
  ));

  // Log entries name a metadata class
  a_log_class :
  assert property (log.valid |-> log.log_class inside {SME_LOG_CTR_TAG, SME_LOG_NODE_TAG,
      SME_LOG_META_POISON, SME_LOG_DRAM_RDERR, SME_LOG_EVICT_FAIL, SME_LOG_META_WRERR});
  a_log_known :
  assert property (!$isunknown(log.valid));

  // No failure is pushed into a full log queue, because the walker has no lost count
  a_log_mac_room :
  assert property (mac_log_push |-> mac_log_room);
  a_log_evict_room :
  assert property (evict_log_push |-> evict_log_room);
  a_log_walk_room :
  assert property (walk_log_push |-> walk_log_room);

  // A taken write-back error is the entry of that clock
  // Tag requests of each eviction walk since it took its victim
  typedef logic [SME_CHAIN-1:0] level_mask_t;
  level_mask_t    asked       [SME_EVICT_WALKS];
  logic           refused     [SME_EVICT_WALKS];
  sme_level_t     victim_level[SME_EVICT_WALKS];
  sme_page_t      victim_page [SME_EVICT_WALKS];
  sme_evict_idx_t ref_holder  [SME_EVICT_WALKS];
  logic           ref_asked   [SME_EVICT_WALKS];

  logic           join_answer;
  sme_level_t     join_level;
  assign join_answer = walk.bump_rsp_valid && walk.bump_rsp_status == SME_BUMP_JOIN;
  assign join_level  = walk.bump_rsp_anchor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < SME_EVICT_WALKS; e++) begin
        asked[e] <= '0;
        victim_level[e] <= walk.evict_level;
        victim_page[e] <= walk.evict_page;
        refused[e] <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < SME_EVICT_WALKS; e++) begin
        if (aes_grant && lane_grant[e] && lane_tag) asked[e][lane_level] <= 1'b1;
        if (walk.evict_valid && walk.evict_ready && evict_take == SME_EVICT_W'(e)) begin
          asked[e] <= '0;
        end
        if (walk.bump_valid && walk.bump_ready && walk.bump_walk == SME_EVICT_W'(e)) begin
          refused[e] <= 1'b0;
        end
        if (join_answer && !join_ok && walk.bump_rsp_walk == SME_EVICT_W'(e)) begin
          refused[e] <= 1'b1;
          ref_holder[e] <= walk.bump_rsp_holder;
          // Only a buffered level of the holder's own chain holds the refused line
          ref_asked[e] <= asked[walk.bump_rsp_holder][join_level] &&
              join_level > victim_level[walk.bump_rsp_holder] &&
              (victim_page[walk.bump_rsp_holder] >> (3 * join_level)) ==
              (walk.bump_rsp_page >> (3 * join_level));
        end
        // The holder's next victim ends the wait
        if (walk.evict_valid && walk.evict_ready && evict_take == ref_holder[e]) begin
          ref_asked[e] <= 1'b0;
        end
      end
    end
  end

  // No join is taken into a level whose tag has been asked
  a_join_before_tag :
  assert property (join_answer && join_ok |-> !asked[walk.bump_rsp_holder][join_level]);

  // A walk refused after its holder asked the level's tag is not sent to bank C again
  // while that holder, in the same walk, still has it
  logic [SME_EVICT_WALKS-1:0] resent_early;
  always_comb begin
    for (int unsigned e = 0; e < SME_EVICT_WALKS; e++) begin
      resent_early[e] = walk.bump_valid && walk.bump_walk == SME_EVICT_W'(e) && refused[e] &&
          ref_asked[e] && ev_holder_busy[ref_holder[e]];
    end
  end
  a_refused_waits :
  assert property (resent_early == '0);

  a_wrerr_last :
  assert property (walk.wrerr_valid && walk.wrerr_ready |-> log.valid &&
      log.log_class == SME_LOG_META_WRERR && log.line == walk.wrerr_line);

endmodule

bind sme_walk sme_walk_chk u_walk_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .walk         (walk),
    .dram         (dram),
    .log          (log),
    .ghash        (ghash),
    .aes_inflight (aes_inflight),
    .mq_count     (mq_count),
    .aes_rsp_valid(aes.rsp_valid),
    .ev_busy      (walk.busy),

    .mac_log_push  (u_log.u_log_mac.in_valid),
    .mac_log_room  (u_log.u_log_mac.in_ready),
    .evict_log_push(u_log.u_log_ev.in_valid),
    .evict_log_room(u_log.u_log_ev.in_ready),
    .walk_log_push (u_log.u_log_walk.in_valid),
    .walk_log_room (u_log.u_log_walk.in_ready),
    .ev_holder_busy(ev_busy),
    .aes_grant     (aes_grant),
    .lane_grant    (lane_grant[SME_EVICT_WALKS-1:0]),
    .lane_tag      (lane_id[6]),
    .lane_level    (lane_id[2:0]),
    .join_ok       (join_ok),
    .evict_take    (ev_take)
);
