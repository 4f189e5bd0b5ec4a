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

    input logic [5:0] aes_inflight,
    input logic [5:0] mq_count,
    input logic       aes_rsp_valid,
    input logic       ev_busy,

    input logic mac_log_push,
    input logic mac_log_room,
    input logic evict_log_push,
    input logic evict_log_room,
    input logic walk_log_push,
    input logic walk_log_room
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
      SME_LOG_META_POISON, SME_LOG_EVICT_FAIL, SME_LOG_META_WRERR});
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
    .walk_log_room (u_log.u_log_walk.in_ready)
);
