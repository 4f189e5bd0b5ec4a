// One eviction walk of the tree walker. It bumps the victim's version at its first
// on-chip ancestor, or joins another walk that holds that ancestor and has not yet asked
// its tag, and then waits for that walk's check. It fetches and checks the off-chip levels in between, writes them back under
// bumped versions and gives the victim its new tag, and finishes on the last B. A failed
// check is retried once, and a second failure leaves the victim stuck and is logged.
module sme_walk_evict
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned GEN_W = 2
) (
    input logic      clk,
    input logic      rst_n,
    input sme_geom_t geom,
    input logic      run,

    // Victims waiting for a walk
    input  logic        evict_valid,
    output logic        evict_ready,
    input  sme_wb_idx_t evict_wb,
    input  sme_level_t  evict_level,
    input  sme_page_t   evict_page,

    // Parent bump in bank C
    output logic         bump_valid,
    input  logic         bump_ready,
    output sme_level_t   bump_level,
    output sme_page_t    bump_page,
    input  logic         bump_rsp_valid,
    input  sme_bump_e    bump_rsp_status,
    input  sme_level_t   bump_rsp_anchor,
    input  sme_version_t bump_rsp_version,
    output logic         evbuf_release,
    input  logic         wake,

    // Join into another walk's buffer, asked with the bump answer
    output logic                       join_valid,
    output sme_level_t                 join_level,
    output logic           [      2:0] join_slot,
    input  logic                       join_ok,
    input  sme_evict_idx_t             join_holder,
    input  logic           [GEN_W-1:0] join_gen,
    output sme_evict_idx_t             wait_holder,
    output sme_level_t                 wait_level,
    output logic           [      2:0] wait_slot,
    output logic           [GEN_W-1:0] wait_gen,
    input  logic                       wait_version_valid,
    input  sme_version_t               wait_version,
    input  logic                       wait_fail,
    input  logic                       wait_go,

    // Joins into this walk's buffers, open from the bump answer until each level's tag
    // request
    output logic         [SME_CHAIN-1:0] hold_open,
    output logic         [SME_CHAIN-1:0] hold_block,
    output logic         [    GEN_W-1:0] hold_gen,
    input  logic                         hold_valid,
    input  sme_level_t                   hold_level,
    input  logic         [          2:0] hold_slot,
    output logic                         give_valid,
    output sme_level_t                   give_level,
    output logic         [          2:0] give_slot,
    output sme_version_t                 give_version,
    output logic                         give_fail,
    output logic                         checked,

    // Victim entry in the write-back buffer
    output sme_wb_idx_t wb_rd_idx,
    input  sme_data_t   wb_rd_data,
    output logic        wb_hash_valid,
    output logic        wb_tag_valid,
    output sme_wb_idx_t wb_tag_idx,
    output sme_tag_t    wb_tag,
    output sme_wb_idx_t wb_stuck_idx,
    input  logic        wb_b_valid,
    input  sme_wb_idx_t wb_b_idx,
    output logic        busy,

    // DRAM, by level
    output logic       ar_valid,
    input  logic       ar_ready,
    output sme_level_t ar_level,
    output sme_line_t  ar_line,
    output logic       w_valid,
    input  logic       w_ready,
    output sme_level_t w_level,
    output sme_line_t  w_line,
    output sme_data_t  w_data,
    input  logic       r_valid,
    input  sme_level_t r_level,
    input  sme_data_t  r_data,
    input  logic       r_bad,
    input  logic       b_valid,
    input  sme_level_t b_level,

    // On-chip top version of the victim's subtree, read with the bump answer
    output logic         top_bump,
    input  sme_version_t top_version,

    // Check and tag requests to the mask lane
    output logic                            aes_valid,
    output sme_block_t                      aes_j0,
    output logic       [SME_CHECK_ID_W-1:0] aes_id,
    input  logic                            aes_grant,

    // Head of the mask queue, taken into the GHASH stage on pop
    input  sme_level_t mq_level,
    input  logic       mq_newtag,
    input  logic       mq_pop,
    output sme_data_t  mq_data,
    output sme_line_t  mq_line,

    // GHASH results
    input logic       rsp_valid,
    input sme_level_t rsp_level,
    input logic       rsp_newtag,
    input logic       rsp_match,
    input sme_tag_t   rsp_tag,

    // Second failure to the log, granted by log_ready
    output logic      log_valid,
    input  logic      log_ready,
    output sme_line_t log_line
);

  typedef enum logic [3:0] {
    EV_IDLE   = 4'd0,
    EV_BUMP   = 4'd1,
    EV_BUMPW  = 4'd2,
    EV_WAIT   = 4'd3,
    EV_FETCH  = 4'd4,
    EV_FETCHW = 4'd5,
    EV_CHECK  = 4'd6,
    EV_CHECKW = 4'd7,
    EV_TAG    = 4'd8,
    EV_TAGW   = 4'd9,
    EV_WRITE  = 4'd10,
    EV_BWAIT  = 4'd11,
    EV_JOINW  = 4'd12,
    EV_JREFW  = 4'd13
  } ev_state_e;

  ev_state_e                    ev_state;
  sme_wb_idx_t                  ev_wb;
  sme_level_t                   ev_level;
  sme_page_t                    ev_page;
  sme_level_t                   ev_anchor;
  sme_version_t                 ev_av_taken;
  logic                         ev_av_add;
  sme_version_t                 ev_av;
  logic                         ev_attempt;
  sme_data_t                    ev_orig     [SME_CHAIN];
  sme_tag_t                     ev_tag      [SME_CHAIN];
  logic         [SME_CHAIN-1:0] ev_arrived;
  logic         [SME_CHAIN-1:0] ev_poison;
  logic         [SME_CHAIN-1:0] ev_pass;
  logic         [SME_CHAIN-1:0] ev_resbad;
  logic         [SME_CHAIN-1:0] ev_need;
  logic         [SME_CHAIN-1:0] ev_sent;
  logic         [SME_CHAIN-1:0] ev_done;
  logic         [SME_CHAIN-1:0] ev_written;
  logic         [SME_CHAIN-1:0] ev_bdone;
  logic                         ev_victim_b;
  sme_level_t                   ev_ptr;
  logic                         ev_woken;
  logic         [    GEN_W-1:0] ev_gen;
  logic                         ev_jfailed;
  logic         [          7:0] ev_jmask    [SME_CHAIN];

  // Buffers between the victim and its anchor
  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_need[j] = (sme_level_t'(j) > ev_level) && (sme_level_t'(j) < ev_anchor);
    end
  end

  function automatic sme_version_t ev_old(int unsigned j, sme_level_t anchor, sme_version_t av_prev,
                                          sme_data_t parent, sme_page_t page);
    if (sme_level_t'(j) == anchor - 1'b1) return av_prev;
    return sme_node_version(parent, sme_child_slot(page, j));
  endfunction

  localparam int unsigned HALF_W = SME_VERSION_W / 2;

  // Own bump of each buffered line, kept off the write data and the GHASH request. A
  // 56-bit increment does not fit one clock behind the slot select, so the low half and
  // its carry are registered first and the high half a clock later. The write and the
  // tag read a line many clocks after its last fetch or join.
  logic         [            HALF_W-1:0] ev_bump_low    [SME_CHAIN];
  logic                                  ev_bump_carry  [SME_CHAIN];
  logic         [SME_VERSION_W-1:HALF_W] ev_bump_high   [SME_CHAIN];
  sme_version_t                          ev_bump_version[SME_CHAIN];
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      sme_version_t own;
      own = (j == 0) ? '0 : sme_node_version(ev_orig[j], sme_child_slot(ev_page, j - 1));
      ev_bump_low[j] <= own[HALF_W-1:0] + 1'b1;
      ev_bump_carry[j] <= &own[HALF_W-1:0];
      ev_bump_high[j] <= own[SME_VERSION_W-1:HALF_W];
      ev_bump_version[j] <= {ev_bump_high[j] + HALF_W'(ev_bump_carry[j]), ev_bump_low[j]};
    end
  end

  sme_data_t ev_bumped[SME_CHAIN];
  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_bumped[j] = ev_orig[j];
      if (j != 0) begin
        ev_bumped[j][SME_VERSION_W*sme_child_slot(ev_page, j-1)+:SME_VERSION_W] =
            ev_bump_version[j];
      end
    end
  end

  // Anchor version after and before its bump. A top or join answer gives the version
  // before, and bank C the version after. Both are taken as answered and adjusted over
  // the next clocks, so that no increment sits behind the answer selects. The tag of the
  // anchor's child reads the version after at least two clocks after the answer, and a
  // check reads the version before at least one DRAM round trip after it.
  logic         [HALF_W-1:0] ev_av_low_next;
  logic                      ev_av_low_carry;
  logic         [HALF_W-1:0] ev_av_low_prev;
  logic                      ev_av_low_borrow;
  sme_version_t              ev_av_prev;

  always_ff @(posedge clk) begin
    ev_av_low_next   <= ev_av_taken[HALF_W-1:0] + 1'b1;
    ev_av_low_carry  <= &ev_av_taken[HALF_W-1:0];
    ev_av_low_prev   <= ev_av_taken[HALF_W-1:0] - 1'b1;
    ev_av_low_borrow <= ev_av_taken[HALF_W-1:0] == '0;
  end

  assign ev_av = ev_av_add ?
      {ev_av_taken[SME_VERSION_W-1:HALF_W] + HALF_W'(ev_av_low_carry), ev_av_low_next} :
      ev_av_taken;
  assign ev_av_prev = ev_av_add ? ev_av_taken :
      {ev_av_taken[SME_VERSION_W-1:HALF_W] - HALF_W'(ev_av_low_borrow), ev_av_low_prev};

  // Chain lines of the victim's page, a clock behind the page
  sme_line_t ev_line[SME_CHAIN];
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_line[j] <= sme_chain_line(geom, ev_page, j);
    end
  end

  // Check and tag versions per level, victim included. They are registered to keep the
  // version arithmetic off the lane request. This is safe because the anchor and the
  // fetched lines settle at least one clock before EV_CHECK reads them and four before
  // EV_TAG, and the anchor version at least two.
  sme_version_t ev_check_v[SME_CHAIN];
  sme_version_t ev_tag_v  [SME_CHAIN];
  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      ev_check_v[j] <= ev_old(j, ev_anchor, ev_av_prev, ev_orig[(j+1)%SME_CHAIN], ev_page);
      ev_tag_v[j] <= (sme_level_t'(j) == ev_anchor - 1'b1) ? ev_av :
          ev_bump_version[(j+1)%SME_CHAIN];
    end
  end

  assign top_bump = (ev_state == EV_BUMPW) && bump_rsp_valid && bump_rsp_status == SME_BUMP_TOP;

  // ---------------------------------------------------------------------------------
  // Requests to the cache and DRAM

  assign evict_ready = (ev_state == EV_IDLE) && run;
  assign bump_valid = (ev_state == EV_BUMP);
  assign bump_level = ev_level;
  assign bump_page = ev_page;
  assign busy = (ev_state != EV_IDLE);
  assign wb_rd_idx = ev_wb;

  sme_level_t ev_next_fetch;
  logic       ev_fetch_left;
  sme_level_t ev_next_write;
  logic       ev_write_left;
  always_comb begin
    ev_fetch_left = 1'b0;
    ev_next_fetch = '0;
    ev_write_left = 1'b0;
    ev_next_write = '0;
    for (int j = SME_CHAIN - 1; j >= 0; j--) begin
      if (ev_need[j] && !ev_sent[j]) begin
        ev_fetch_left = 1'b1;
        ev_next_fetch = sme_level_t'(j);
      end
      if (ev_need[j] && !ev_written[j]) begin
        ev_write_left = 1'b1;
        ev_next_write = sme_level_t'(j);
      end
    end
  end

  assign ar_valid = (ev_state == EV_FETCH) && ev_fetch_left;
  assign ar_level = ev_next_fetch;
  assign ar_line  = ev_line[ev_next_fetch];
  assign w_valid  = (ev_state == EV_WRITE) && ev_write_left;
  assign w_level  = ev_next_write;
  assign w_line   = ev_line[ev_next_write];
  always_comb begin
    w_data = ev_bumped[ev_next_write];
    w_data[SME_META_TAG_LSB+:SME_TAG_W] = ev_tag[ev_next_write];
  end

  // ---------------------------------------------------------------------------------
  // Checks and tags, top down

  sme_version_t aes_version;
  logic         ev_tag_clear;
  always_comb begin
    aes_valid = 1'b0;
    aes_version = ev_check_v[ev_ptr];
    aes_id = {2'b10, 3'd0, ev_ptr};
    if (ev_state == EV_CHECK) begin
      aes_valid = 1'b1;
    end else if (ev_state == EV_TAG) begin
      aes_valid = ev_tag_clear;
      aes_id = {2'b11, 3'd0, ev_ptr};
      aes_version = ev_tag_v[ev_ptr];
    end
  end
  assign aes_j0 = sme_meta_j0(ev_line[ev_ptr], aes_version);

  // Old contents are checked, new ones tagged; the victim comes from its write-back entry
  always_comb begin
    if (!mq_newtag) mq_data = ev_orig[mq_level];
    else if (mq_level == ev_level) mq_data = wb_rd_data;
    else mq_data = ev_bumped[mq_level];
  end
  assign mq_line = ev_line[mq_level];

  logic ev_checks_done;
  logic ev_tags_done;
  logic ev_all_b;
  assign ev_checks_done = ((ev_done & ev_need) == ev_need);
  assign ev_tags_done = ((ev_done & (ev_need | (SME_CHAIN'(1) << ev_level))) ==
                         (ev_need | (SME_CHAIN'(1) << ev_level)));
  assign ev_all_b = ((ev_bdone & ev_need) == ev_need) && ev_victim_b;

  logic ev_fail_now;
  assign ev_fail_now = (ev_state == EV_CHECKW) && ev_checks_done &&
      (((~ev_pass | ev_resbad | ev_poison) & ev_need) != '0);

  // A walk waiting on its holder's check fails with it
  logic ev_jfail_now;
  assign ev_jfail_now = (ev_state == EV_JOINW) && ev_jfailed;

  assign wb_hash_valid = (ev_state == EV_TAG) && aes_grant && ev_ptr == ev_level;
  assign wb_tag_valid = rsp_valid && rsp_newtag && rsp_level == ev_level;
  assign wb_tag_idx = ev_wb;
  assign wb_tag = rsp_tag;
  // A second failure holds the walk until the log has room for its entry
  logic ev_log_wait;
  assign ev_log_wait = (ev_fail_now || ev_jfail_now) && ev_attempt && !log_ready;

  assign log_valid = (ev_fail_now || ev_jfail_now) && ev_attempt;
  assign log_line = ev_line[ev_level];
  logic wb_stuck_valid;
  assign wb_stuck_valid = log_valid && log_ready;
  assign wb_stuck_idx   = ev_wb;

  // ---------------------------------------------------------------------------------
  // Joins

  // A bump that met another walk's buffer asks that walk here. A refused join drops
  // the levels this walk claimed on the way up and waits for its holder to let go.
  logic ev_join_answer;
  logic ev_join_refused;
  logic ev_jretry;
  assign ev_join_answer = (ev_state == EV_BUMPW) && bump_rsp_valid &&
      bump_rsp_status == SME_BUMP_JOIN;
  assign join_valid = ev_join_answer;
  assign join_level = bump_rsp_anchor;
  assign join_slot = sme_child_slot(ev_page, int'(bump_rsp_anchor) - 1);
  assign ev_join_refused = ev_join_answer && !join_ok;
  assign ev_jretry = ev_jfail_now && !ev_attempt;

  assign evbuf_release = ((ev_state == EV_BWAIT) && ev_all_b) || wb_stuck_valid ||
      ev_join_refused || ev_jretry;

  // Holding states, from the bump answer to the last B
  logic ev_holding;
  assign ev_holding = !(ev_state inside {EV_IDLE, EV_BUMP, EV_BUMPW, EV_WAIT, EV_JREFW});

  // A level takes joiners until its tag request is offered, so that the join mask of a
  // level is empty when its tag is asked. Joins taken before the check wait in the mask
  // and are applied to the checked copy.
  logic [SME_CHAIN-1:0] ev_asked;
  logic                 ev_passed;
  logic                 ev_dropping;
  assign ev_dropping = ev_fail_now || ev_jfail_now;
  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      hold_open[j] = ev_holding && ev_need[j] && !ev_asked[j] && !ev_dropping &&
          !(ev_state == EV_TAG && ev_ptr == sme_level_t'(j) && ev_tag_clear);
      hold_block[j] = (ev_state == EV_BUMPW) || (ev_holding && ev_need[j] && ev_asked[j]);
    end
  end
  assign hold_gen = ev_gen;
  assign checked  = (ev_state == EV_CHECKW) && ev_checks_done && !ev_fail_now;

  // Join mask, applied one slot a clock once the check has passed. The pointer walks
  // the levels, so that each pick looks at one level's eight slots.
  sme_level_t       ev_aptr;
  logic       [7:0] ev_arow;
  logic             ev_apply;
  logic       [2:0] ev_aslot;
  assign ev_arow  = ev_jmask[ev_aptr];
  assign ev_apply = ev_passed && ev_arow != '0;
  always_comb begin
    ev_aslot = '0;
    for (int s = 7; s >= 0; s--) begin
      if (ev_arow[s]) ev_aslot = 3'(s);
    end
  end

  // The joiner's bump lands in the checked copy a clock after its pick, so that the
  // increment follows a register. Two joiners never share a slot, because each one
  // bumps the version of its own child line.
  logic               ev_join_pend;
  sme_level_t         ev_join_pend_level;
  logic         [2:0] ev_join_pend_slot;
  sme_version_t       ev_join_pend_version;

  assign ev_tag_clear = (ev_jmask[ev_ptr] == '0) && !(ev_join_pend && ev_join_pend_level == ev_ptr);

  assign give_valid = ev_join_pend;
  assign give_level = ev_join_pend_level;
  assign give_slot = ev_join_pend_slot;
  assign give_version = ev_join_pend_version;

  // The joiners of a dropped mask have failed once
  logic ev_give_fail;
  assign give_fail = ev_give_fail;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_join_pend <= 1'b0;
      ev_give_fail <= 1'b0;
      ev_aptr <= '0;
      for (int unsigned j = 0; j < SME_CHAIN; j++) ev_jmask[j] <= '0;
    end else begin
      ev_join_pend <= ev_apply;
      ev_give_fail <= 1'b0;
      if (ev_passed && !ev_apply) begin
        ev_aptr <= (ev_aptr == sme_level_t'(SME_CHAIN - 1)) ? '0 : ev_aptr + 1'b1;
      end
      if (ev_apply) ev_jmask[ev_aptr][ev_aslot] <= 1'b0;
      if (hold_valid) ev_jmask[hold_level][hold_slot] <= 1'b1;
      if (ev_dropping && !ev_log_wait) begin
        ev_give_fail <= 1'b1;
        for (int unsigned j = 0; j < SME_CHAIN; j++) ev_jmask[j] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    ev_join_pend_level   <= ev_aptr;
    ev_join_pend_slot    <= ev_aslot;
    ev_join_pend_version <= sme_node_version(ev_orig[ev_aptr], ev_aslot);
  end

  // Holder, level, slot and generation of this walk's own join or refusal
  always_ff @(posedge clk) begin
    if (ev_join_answer) begin
      wait_holder <= join_holder;
      wait_level  <= join_level;
      wait_slot   <= join_slot;
      wait_gen    <= join_gen;
    end
  end

  // ---------------------------------------------------------------------------------
  // State

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_state <= EV_IDLE;
      ev_attempt <= 1'b0;
      ev_level <= '0;
      ev_anchor <= '0;
      ev_arrived <= '0;
      ev_poison <= '0;
      ev_pass <= '0;
      ev_resbad <= '0;
      ev_sent <= '0;
      ev_done <= '0;
      ev_written <= '0;
      ev_bdone <= '0;
      ev_victim_b <= 1'b0;
      ev_ptr <= '0;
      ev_woken <= 1'b0;
      ev_passed <= 1'b0;
      ev_asked <= '0;
      ev_gen <= '0;
      ev_jfailed <= 1'b0;
    end else begin
      case (ev_state)
        EV_IDLE: begin
          if (evict_valid && evict_ready) begin
            ev_state <= EV_BUMP;
            ev_wb <= evict_wb;
            ev_level <= evict_level;
            ev_page <= evict_page;
            ev_attempt <= 1'b0;
            ev_anchor <= evict_level + 1'b1;
            ev_victim_b <= 1'b0;
            ev_passed <= 1'b0;
            ev_asked <= '0;
            ev_gen <= ev_gen + 1'b1;
            ev_jfailed <= 1'b0;
          end
        end
        EV_BUMP: begin
          if (bump_ready) ev_state <= EV_BUMPW;
        end
        EV_BUMPW: begin
          if (bump_rsp_valid) begin
            // A wait is answered at once if anything moved since the bump was taken
            if (bump_rsp_status == SME_BUMP_WAIT) begin
              ev_state <= (ev_woken || wake) ? EV_BUMP : EV_WAIT;
            end else if (ev_join_refused) begin
              ev_state <= EV_JREFW;
            end else begin
              ev_anchor <= bump_rsp_anchor;
              ev_av_add <= bump_rsp_status == SME_BUMP_TOP || bump_rsp_status == SME_BUMP_JOIN;
              // A join's version comes with its holder's check
              if (bump_rsp_status == SME_BUMP_TOP) ev_av_taken <= top_version;
              else if (bump_rsp_status != SME_BUMP_JOIN) ev_av_taken <= bump_rsp_version;
              ev_sent <= '0;
              ev_arrived <= '0;
              ev_poison <= '0;
              ev_done <= '0;
              ev_pass <= '0;
              ev_resbad <= '0;
              ev_written <= '0;
              ev_bdone <= '0;
              ev_state <= ev_join_answer ? EV_JOINW : EV_FETCH;
            end
          end
        end
        EV_WAIT: begin
          if (wake) ev_state <= EV_BUMP;
        end
        EV_JREFW: begin
          if (wait_go) ev_state <= EV_BUMP;
        end
        EV_JOINW: begin
          if (ev_jfail_now) begin
            if (!ev_log_wait) begin
              ev_jfailed <= 1'b0;
              ev_attempt <= 1'b1;
              ev_state   <= ev_attempt ? EV_IDLE : EV_BUMP;
            end
          end else if (wait_version_valid) begin
            ev_av_taken <= wait_version;
            ev_state <= EV_FETCH;
          end
        end
        EV_FETCH: begin
          if (!ev_fetch_left) begin
            ev_state <= EV_FETCHW;
          end else if (ar_ready) begin
            ev_sent[ev_next_fetch] <= 1'b1;
          end
        end
        EV_FETCHW: begin
          if ((ev_arrived & ev_need) == ev_need) begin
            ev_done  <= '0;
            ev_ptr   <= ev_anchor - 1'b1;
            ev_state <= (ev_need == '0) ? EV_TAG : EV_CHECK;
            if (ev_need == '0) ev_ptr <= ev_level;
          end
        end
        EV_CHECK: begin
          if (aes_grant) begin
            if (ev_ptr == ev_level + 1'b1) ev_state <= EV_CHECKW;
            else ev_ptr <= ev_ptr - 1'b1;
          end
        end
        EV_CHECKW: begin
          if (ev_checks_done && !ev_log_wait) begin
            ev_done <= '0;
            if (ev_fail_now) begin
              if (!ev_attempt) begin
                ev_attempt <= 1'b1;
                ev_sent <= '0;
                ev_arrived <= '0;
                ev_poison <= '0;
                ev_pass <= '0;
                ev_resbad <= '0;
                ev_state <= EV_FETCH;
              end else begin
                ev_state <= EV_IDLE;
              end
            end else begin
              ev_ptr    <= ev_anchor - 1'b1;
              ev_state  <= EV_TAG;
              ev_passed <= 1'b1;
            end
          end
        end
        EV_TAG: begin
          if (aes_grant) begin
            ev_asked[ev_ptr] <= 1'b1;
            if (ev_ptr == ev_level) ev_state <= EV_TAGW;
            else ev_ptr <= ev_ptr - 1'b1;
          end
        end
        EV_TAGW: begin
          // Without ancestor buffers the write-back entry holds the victim until its B
          if (ev_tags_done) ev_state <= (ev_need == '0) ? EV_IDLE : EV_WRITE;
        end
        EV_WRITE: begin
          if (!ev_write_left) begin
            ev_state <= EV_BWAIT;
          end else if (w_ready) begin
            ev_written[ev_next_write] <= 1'b1;
          end
        end
        EV_BWAIT: begin
          if (ev_all_b) ev_state <= EV_IDLE;
        end
        default: ev_state <= EV_IDLE;
      endcase

      if (r_valid) begin
        ev_arrived[r_level] <= 1'b1;
        ev_poison[r_level]  <= r_bad;
      end
      if (b_valid) ev_bdone[b_level] <= 1'b1;

      if (ev_state == EV_JOINW && wait_fail) ev_jfailed <= 1'b1;
      if (bump_valid && bump_ready) ev_woken <= wake;
      else if (wake) ev_woken <= 1'b1;
      if (wb_b_valid && wb_b_idx == ev_wb && ev_state != EV_IDLE) ev_victim_b <= 1'b1;
      if (mq_pop && !mq_newtag) begin
        ev_resbad[mq_level] <=
            sme_meta_reserved_bad(mq_data[SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB], mq_level);
      end
      if (rsp_valid) begin
        ev_done[rsp_level] <= 1'b1;
        if (!rsp_newtag) ev_pass[rsp_level] <= rsp_match;
        else ev_tag[rsp_level] <= rsp_tag;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid) ev_orig[r_level] <= r_data;
    if (ev_join_pend) begin
      ev_orig[ev_join_pend_level][SME_VERSION_W*ev_join_pend_slot+:SME_VERSION_W] <=
          sme_version_next(ev_join_pend_version);
    end
  end

endmodule
