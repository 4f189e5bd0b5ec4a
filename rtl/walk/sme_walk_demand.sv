// Demand walks of the tree walker. A walk waits for every fetch of its chain, then checks
// all levels top down against the versions in their fresh parents and installs the chain
// top down once it has passed. A failing level fails itself and every level below it,
// while the levels above it are verified and installed as usual, because another walk
// may be anchored on one of them.
module sme_walk_demand
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input sme_geom_t geom,

    // Walk starts and MSHR status
    input logic                                           start_valid,
    input logic          [SME_WALK_W-1:0]                 start_walk,
    input sme_page_t                                      start_page,
    input sme_level_t                                     start_levels,
    input logic          [ SME_CHAIN-1:0][SME_MSHR_W-1:0] start_mshr,
    input sme_anchor_e                                    start_anchor,
    input sme_mshr_idx_t                                  start_anchor_mshr,
    input sme_version_t                                   start_version,
    input logic          [ SME_MSHRS-1:0]                 mshr_arrived,
    input logic          [ SME_MSHRS-1:0]                 mshr_poison,
    input logic          [ SME_MSHRS-1:0]                 mshr_read_error,
    input logic          [ SME_MSHRS-1:0]                 mshr_verified,
    input logic          [ SME_MSHRS-1:0]                 mshr_failed,
    input logic          [ SME_MSHRS-1:0]                 mshr_unused,
    input logic          [ SME_MSHRS-1:0]                 mshr_held,

    // MSHR data reads
    output sme_mshr_idx_t rd0_idx,
    input  sme_data_t     rd0_data,
    output sme_mshr_idx_t rd1_idx,
    input  sme_data_t     rd1_data,

    // Chain results, anchor release, installs and finished walks
    output logic          [SME_MSHRS-1:0] mshr_verify,
    output logic          [SME_MSHRS-1:0] mshr_fail,
    output logic                          release_valid,
    output sme_mshr_idx_t                 release_mshr,
    output logic                          install_valid,
    input  logic                          install_ready,
    output sme_mshr_idx_t                 install_mshr,
    input  logic                          install_ack,
    input  logic                          install_nack,
    output logic          [SME_WALKS-1:0] walk_done,

    // On-chip top version of a starting walk
    output logic         [SME_TOP_W-1:0] top_idx,
    input  sme_version_t                 top_version,

    // Check requests to the mask lane
    output logic                            aes_valid,
    output sme_block_t                      aes_j0,
    output logic       [SME_CHECK_ID_W-1:0] aes_id,
    input  logic                            aes_grant,

    // Head of the mask queue, taken into the GHASH stage on pop
    input  logic       [SME_WALK_W-1:0] mq_walk,
    input  sme_level_t                  mq_level,
    input  logic                        mq_pop,
    output sme_data_t                   mq_data,
    output sme_line_t                   mq_line,

    // GHASH results
    input logic                        rsp_valid,
    input logic       [SME_WALK_W-1:0] rsp_walk,
    input sme_level_t                  rsp_level,
    input logic                        rsp_match,

    // Failing chain to the log
    output logic           log_valid,
    input  logic           log_ready,
    output sme_log_class_e log_class,
    output sme_line_t      log_line
);

  typedef enum logic [2:0] {
    DW_IDLE    = 3'd0,
    DW_FETCH   = 3'd1,
    DW_ISSUE   = 3'd2,
    DW_WAIT    = 3'd3,
    DW_DECIDE  = 3'd4,
    DW_INSTALL = 3'd5
  } dw_state_e;

  localparam int unsigned INSTALL_RETRY = 4;

  // ---------------------------------------------------------------------------------
  // Walk state

  dw_state_e                                     dw_state     [SME_WALKS];
  sme_page_t                                     dw_page      [SME_WALKS];
  sme_level_t                                    dw_levels    [SME_WALKS];
  logic          [SME_CHAIN-1:0][SME_MSHR_W-1:0] dw_mshr      [SME_WALKS];
  sme_anchor_e                                   dw_anchor    [SME_WALKS];
  sme_mshr_idx_t                                 dw_amshr     [SME_WALKS];
  sme_version_t                                  dw_version   [SME_WALKS];
  sme_level_t                                    dw_ptr       [SME_WALKS];
  sme_level_t                                    dw_done      [SME_WALKS];
  sme_level_t                                    dw_floor     [SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_pass      [SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_resbad    [SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_poison    [SME_WALKS];
  logic          [SME_CHAIN-1:0]                 dw_read_error[SME_WALKS];

  logic          [SME_MSHRS-1:0]                 dw_mshr_vec  [SME_WALKS];
  logic          [SME_WALKS-1:0]                 dw_fetched;
  logic          [SME_WALKS-1:0]                 dw_resolved;

  always_comb begin
    for (int unsigned w = 0; w < SME_WALKS; w++) begin
      dw_mshr_vec[w] = '0;
      dw_fetched[w] = 1'b1;
      dw_poison[w] = '0;
      dw_read_error[w] = '0;
      for (int unsigned k = 0; k < SME_CHAIN; k++) begin
        if (sme_level_t'(k) < dw_levels[w]) begin
          dw_mshr_vec[w][dw_mshr[w][k]] = 1'b1;
          if (!mshr_arrived[dw_mshr[w][k]]) dw_fetched[w] = 1'b0;
          dw_poison[w][k] = mshr_poison[dw_mshr[w][k]];
          dw_read_error[w][k] = mshr_read_error[dw_mshr[w][k]];
        end
      end
      if (dw_anchor[w] == SME_ANCHOR_MSHR && !mshr_arrived[dw_amshr[w]]) begin
        dw_fetched[w] = 1'b0;
      end
      dw_resolved[w] = (dw_anchor[w] != SME_ANCHOR_MSHR) || mshr_verified[dw_amshr[w]] ||
          mshr_failed[dw_amshr[w]];
    end
  end

  assign top_idx = SME_TOP_W'(start_page >> (3 * geom.levels));

  // ---------------------------------------------------------------------------------
  // Check issue: one level per clock, top down, from the lowest walk ready to issue

  logic                  is_valid;
  logic [SME_WALK_W-1:0] is_walk;
  always_comb begin
    is_valid = 1'b0;
    is_walk  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (dw_state[w] == DW_ISSUE) begin
        is_valid = 1'b1;
        is_walk  = SME_WALK_W'(w);
      end
    end
  end

  sme_level_t   is_level;
  logic         is_from_anchor;
  sme_version_t is_version;
  sme_line_t    is_line;
  assign is_level = dw_ptr[is_walk];
  assign is_from_anchor = (is_level == dw_levels[is_walk] - 1'b1);
  assign rd1_idx = is_from_anchor ? dw_amshr[is_walk] : dw_mshr[is_walk][is_level+1'b1];
  assign is_line = sme_chain_line(geom, dw_page[is_walk], int'(is_level));
  always_comb begin
    if (is_from_anchor && dw_anchor[is_walk] != SME_ANCHOR_MSHR) begin
      is_version = dw_version[is_walk];
    end else begin
      is_version = sme_node_version(rd1_data, sme_child_slot(dw_page[is_walk], int'(is_level)));
    end
  end

  // Check stage. The MSHR read of the parent version is registered here, so the 512-bit
  // MSHR mux never reaches the lane request. MSHR data of a walk in ISSUE stays put
  // until its decision, and an anchor MSHR is held by its dependency count.
  logic cs_load;
  assign cs_load = is_valid && (!aes_valid || aes_grant);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aes_valid <= 1'b0;
    end else if (cs_load) begin
      aes_valid <= 1'b1;
    end else if (aes_grant) begin
      aes_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (cs_load) begin
      aes_j0 <= sme_meta_j0(is_line, is_version);
      aes_id <= {2'b00, is_walk, is_level};
    end
  end

  // Chain line at the mask queue head
  assign rd0_idx = dw_mshr[mq_walk][mq_level];
  assign mq_data = rd0_data;
  assign mq_line = sme_chain_line(geom, dw_page[mq_walk], int'(mq_level));

  // ---------------------------------------------------------------------------------
  // Decisions and installs, one walk per clock each

  logic                  dc_pick;
  logic                  dc_valid;
  logic                  fail_valid;
  logic [SME_WALK_W-1:0] dc_walk;
  logic                  in_valid;
  logic [SME_WALK_W-1:0] in_walk;
  logic                  in_busy;
  logic                  in_wait;
  logic [SME_WALK_W-1:0] in_cur;
  logic [           3:0] in_delay;

  always_comb begin
    dc_pick  = 1'b0;
    dc_walk  = '0;
    in_valid = 1'b0;
    in_walk  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (dw_state[w] == DW_DECIDE) begin
        dc_pick = 1'b1;
        dc_walk = SME_WALK_W'(w);
      end
      if (dw_state[w] == DW_INSTALL) begin
        in_valid = 1'b1;
        in_walk  = SME_WALK_W'(w);
      end
    end
  end

  // Decisions wait while the log queue is full, so that a failing chain never releases
  // its MSHRs without its entry. Passing chains wait too, which keeps the log's ready
  // off the path through the chain check. A failing chain's entry reaches the queue a
  // clock after its decision, so the next decision also waits for that clock, because
  // the queue's ready does not count the entry yet.
  assign dc_valid = dc_pick && log_ready && !fail_valid;

  // The highest failing level and everything below it fail. The levels above it passed
  // against a trusted parent, so they are verified and installed.
  logic                       dc_anchor_failed;
  logic                       dc_ok;
  logic                       dc_any_good;
  logic       [SME_CHAIN-1:0] dc_bad;
  sme_level_t                 dc_log_level;
  sme_level_t                 dc_floor;
  logic       [SME_MSHRS-1:0] dc_good_vec;
  always_comb begin
    logic [SME_CHAIN-1:0] in_chain;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      in_chain[k] = sme_level_t'(k) < dw_levels[dc_walk];
    end
    dc_anchor_failed = (dw_anchor[dc_walk] == SME_ANCHOR_MSHR) && mshr_failed[dw_amshr[dc_walk]];
    dc_bad = (dw_poison[dc_walk] | ~dw_pass[dc_walk] | dw_resbad[dc_walk]) & in_chain;
    dc_ok = !dc_anchor_failed && (dc_bad == '0);
    dc_log_level = '0;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      if (dc_bad[k]) dc_log_level = sme_level_t'(k);
    end

    dc_floor = dc_ok ? '0 : dc_log_level + 1'b1;
    dc_any_good = 1'b0;
    dc_good_vec = '0;
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      if (in_chain[k] && !dc_anchor_failed && sme_level_t'(k) >= dc_floor) begin
        dc_any_good = 1'b1;
        dc_good_vec[dw_mshr[dc_walk][k]] = 1'b1;
      end
    end
  end

  always_comb begin
    mshr_verify = '0;
    mshr_fail   = '0;
    if (dc_valid) begin
      mshr_verify = dc_good_vec;
      mshr_fail   = dw_mshr_vec[dc_walk] & ~dc_good_vec;
    end
  end
  assign release_valid = dc_valid && dw_anchor[dc_walk] == SME_ANCHOR_MSHR;
  assign release_mshr  = dw_amshr[dc_walk];

  // Log of a failing chain. Its level and page are registered and the chain line is added
  // up a clock later, to keep the walk and level picks off the line adder.
  sme_log_class_e                                 fail_class;
  sme_level_t                                     fail_level;
  sme_page_t                                      fail_page;
  logic           [SME_CHAIN-1:0][SME_MSHR_W-1:0] fail_mshr;
  logic           [SME_CHAIN-1:0]                 fail_bad;
  logic                                           fail_quiet;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
    end else begin
      fail_valid <= dc_valid && !dc_ok && !dc_anchor_failed;
    end
  end

  always_ff @(posedge clk) begin
    if (dw_read_error[dc_walk][dc_log_level]) fail_class <= SME_LOG_DRAM_RDERR;
    else if (dw_poison[dc_walk][dc_log_level]) fail_class <= SME_LOG_META_POISON;
    else if (dc_log_level == '0) fail_class <= SME_LOG_CTR_TAG;
    else fail_class <= SME_LOG_NODE_TAG;
    fail_level <= dc_log_level;
    fail_page  <= dw_page[dc_walk];
    fail_mshr  <= dw_mshr[dc_walk];
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      fail_bad[k] <= sme_level_t'(k) < dw_levels[dc_walk] && sme_level_t'(k) < dc_floor;
    end
  end

  // A prefetch that no request has met, and whose failed lines no other walk is anchored
  // on, fails without a log entry. The test is made a clock after the decision, so a
  // request that met the counter line or a walk that took an anchor in the clock of the
  // decision is seen.
  always_comb begin
    fail_quiet = mshr_unused[fail_mshr[0]];
    for (int unsigned k = 0; k < SME_CHAIN; k++) begin
      if (fail_bad[k] && mshr_held[fail_mshr[k]]) fail_quiet = 1'b0;
    end
  end

  assign log_valid = fail_valid && !fail_quiet;
  assign log_class = fail_class;
  assign log_line = sme_chain_line(geom, fail_page, int'(fail_level));

  assign install_valid = in_busy && !in_wait && in_delay == '0;
  assign install_mshr = dw_mshr[in_cur][dw_ptr[in_cur]];

  // ---------------------------------------------------------------------------------
  // State

  logic [SME_WALKS-1:0] done_pulse;
  assign walk_done = done_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        dw_state[w]  <= DW_IDLE;
        dw_levels[w] <= '0;
        dw_anchor[w] <= SME_ANCHOR_TOP;
      end
      done_pulse <= '0;
      in_busy <= 1'b0;
      in_wait <= 1'b0;
      in_cur <= '0;
      in_delay <= '0;
    end else begin
      done_pulse <= '0;

      // Walk start
      if (start_valid) begin
        dw_state[start_walk] <= DW_FETCH;
        dw_page[start_walk] <= start_page;
        dw_levels[start_walk] <= start_levels;
        dw_mshr[start_walk] <= start_mshr;
        dw_anchor[start_walk] <= start_anchor;
        dw_amshr[start_walk] <= start_anchor_mshr;
        dw_version[start_walk] <= (start_anchor == SME_ANCHOR_TOP) ? top_version : start_version;
        dw_ptr[start_walk] <= start_levels - 1'b1;
        dw_done[start_walk] <= '0;
        dw_pass[start_walk] <= '0;
        dw_resbad[start_walk] <= '0;
      end

      // A poisoned chain is checked like any other, so the levels above the poisoned
      // line are judged too
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        case (dw_state[w])
          DW_FETCH: begin
            if (dw_fetched[w]) dw_state[w] <= DW_ISSUE;
          end
          DW_WAIT: begin
            if (dw_done[w] == dw_levels[w] && dw_resolved[w]) dw_state[w] <= DW_DECIDE;
          end
          default: ;
        endcase
      end

      if (cs_load) begin
        if (dw_ptr[is_walk] == '0) dw_state[is_walk] <= DW_WAIT;
        else dw_ptr[is_walk] <= dw_ptr[is_walk] - 1'b1;
      end

      if (mq_pop) begin
        dw_resbad[mq_walk][mq_level] <=
            sme_meta_reserved_bad(mq_data[SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB], mq_level);
      end
      if (rsp_valid) begin
        dw_pass[rsp_walk][rsp_level] <= rsp_match;
        dw_done[rsp_walk] <= dw_done[rsp_walk] + 1'b1;
      end

      if (dc_valid) begin
        if (dc_any_good) begin
          dw_state[dc_walk] <= DW_INSTALL;
          dw_ptr[dc_walk]   <= dw_levels[dc_walk] - 1'b1;
          dw_floor[dc_walk] <= dc_floor;
        end else begin
          dw_state[dc_walk]   <= DW_IDLE;
          done_pulse[dc_walk] <= 1'b1;
        end
      end

      // Installs, top down, one request at a time
      if (in_delay != '0) in_delay <= in_delay - 1'b1;
      if (!in_busy) begin
        if (in_valid) begin
          in_busy <= 1'b1;
          in_cur  <= in_walk;
        end
      end else if (install_valid && install_ready) begin
        in_wait <= 1'b1;
      end else if (in_wait && install_ack) begin
        in_wait <= 1'b0;
        if (dw_ptr[in_cur] == dw_floor[in_cur]) begin
          in_busy <= 1'b0;
          dw_state[in_cur] <= DW_IDLE;
          done_pulse[in_cur] <= 1'b1;
        end else begin
          dw_ptr[in_cur] <= dw_ptr[in_cur] - 1'b1;
        end
      end else if (in_wait && install_nack) begin
        in_wait  <= 1'b0;
        in_delay <= 4'(INSTALL_RETRY);
      end
    end
  end

endmodule
