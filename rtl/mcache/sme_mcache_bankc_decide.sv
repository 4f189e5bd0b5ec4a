// Stage D of bank C. It decides each pass from the tags and hits that C registered and
// the MSHR and write-back compares, and drives the tag writes, the MSHR and buffer
// updates, the search table and the column read of R. The hits are a clock older than
// the previous decision, so we keep the lines that decision moved and look again when a
// pass meets one of them.
module sme_mcache_bankc_decide
  import sme_pkg::*;
  import sme_meta_pkg::*;
  import sme_mcache_bankc_pkg::*;
#(
    parameter  type         req_t   = logic,
    parameter  type         ways_t  = logic,
    parameter  type         stage_t = logic,
    parameter  int unsigned SETS    = 64,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned WAY_W   = $clog2(WAYS),
    localparam int unsigned TAGF_W  = SME_LINE_W - SET_W,
    localparam int unsigned DEPTH   = SETS * WAYS,
    localparam int unsigned ADDR_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W   = $clog2(SME_MSHRS + 1),
    localparam int unsigned LISTS   = SME_MSHRS + SME_WB + 1,
    localparam int unsigned LIST_W  = $clog2(LISTS)
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       clear,
    input sme_level_t                                 levels,
    input logic       [SME_CHAIN-1:0][SME_LINE_W-1:0] level_base,

    // Pass in D
    input  logic                           d_valid,
    input  sme_cin_e                       d_in,
    input  req_t                           d_req,
    input  sme_page_t                      d_page,
    input  sme_level_t                     d_level,
    input  sme_line_t                      d_line,
    input  logic          [SME_WALK_W-1:0] d_walk,
    input  sme_mshr_idx_t                  d_mshr,
    input  ways_t                          d_ways,
    input  logic                           d_way_hit,
    input  logic          [     WAY_W-1:0] d_way,
    output logic                           d_stale,

    // Passes behind it in T and C
    input logic      t_valid,
    input sme_cin_e  t_in,
    input sme_line_t t_line,
    input logic      c_valid,
    input sme_cin_e  c_in,
    input sme_line_t c_line,

    // MSHR file and write-back buffer
    input logic                                             mshr_hit,
    input sme_mshr_idx_t                                    mshr_hit_idx,
    input logic                                             wb_hit,
    input sme_wb_idx_t                                      wb_hit_idx,
    input logic                                             evb_hit,
    input sme_evict_idx_t                                   evb_hit_walk,
    input logic            [ SME_CHAIN-1:0]                 mshr_pick_valid,
    input logic            [ SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr_pick,
    input logic                                             mshr_pick_fresh,
    input logic            [     CNT_W-1:0]                 mshr_avail,
    input sme_mshr_state_e                                  mshr_state     [SME_MSHRS],
    input logic            [ SME_MSHRS-1:0]                 mshr_dirty,
    input logic            [SME_DEPS_W-1:0]                 mshr_deps      [SME_MSHRS],
    input logic            [ SME_MSHRS-1:0]                 mshr_hold,
    input logic                                             wb_room,
    input sme_wb_idx_t                                      wb_new,
    input sme_wb_state_e                                    wb_state       [   SME_WB],
    input logic            [    SME_WB-1:0]                 wb_ok,
    input logic            [    SME_WB-1:0]                 wb_hashed,
    input logic            [ SME_MSHRS-1:0]                 pin_at_install,
    input logic            [ SME_MSHRS-1:0]                 mshr_unused,
    input logic                                             pf_room,

    // Search table and the bump in flight. An event marks the node lines that the
    // previous decision brought on chip (the levels of a walk grant or a bump's claim).
    input  logic                           walk_free,
    input  logic                           d_clean,
    input  sme_mshr_idx_t                  d_walk_mshr,
    input  logic                           event_valid,
    input  logic           [SME_CHAIN-1:0] bs_claim,
    input  sme_evict_idx_t                 bs_walk,
    output logic                           first_miss,
    output sme_level_t                     anchor_level,
    output logic                           ws_start,
    output logic                           ws_next,
    output logic                           ws_wait,
    output logic                           ws_retry,
    output logic                           ws_restart,
    output logic                           bs_next,
    output logic                           bs_again,
    output logic                           bs_done,

    // Tag writes
    input  logic                    last_ins,
    input  logic       [ WAY_W-1:0] last_way,
    output logic                    ins_we,
    output logic       [ SET_W-1:0] ins_set,
    output logic       [ WAY_W-1:0] ins_way,
    output logic                    ins_dirty_new,
    output logic                    ins_pin_new,
    output logic                    ins_unused_new,
    output logic       [TAGF_W-1:0] ins_tag,
    output sme_level_t              ins_level,
    output logic                    set_dirty,
    output logic       [ SET_W-1:0] dirty_set,
    output logic       [ WAY_W-1:0] dirty_way,
    output logic                    unpin_we,
    output logic       [ SET_W-1:0] unpin_set,
    output logic       [ WAY_W-1:0] unpin_way,
    output logic                    use_we,
    output logic       [ SET_W-1:0] use_set,
    output logic       [ WAY_W-1:0] use_way,

    // First use of a line, prefetch outcome
    output logic look_valid,
    output logic look_first,
    output logic mshr_use,
    output logic pf_issue,
    output logic pf_drop,

    // Wait lists
    output logic                         wait_append,
    output logic [           LIST_W-1:0] wait_list,
    output logic [SME_PAGE_LINES_LOG2:0] wait_info,
    output logic                         unpin_mshr,

    // MSHR and write-back updates
    output logic                                          alloc,
    output logic          [SME_CHAIN-1:0]                 alloc_level,
    output logic          [SME_CHAIN-1:0][SME_MSHR_W-1:0] alloc_idx,
    output logic                                          dep,
    output sme_mshr_idx_t                                 dep_idx,
    output logic                                          install_ack,
    output logic                                          install_nack,
    output logic                                          wb_alloc,
    output sme_line_t                                     wb_alloc_line,
    output sme_level_t                                    wb_alloc_level,
    output sme_page_t                                     wb_alloc_page,
    output logic                                          mshr_bump,
    output sme_mshr_idx_t                                 mshr_bump_idx,
    output logic                                          wb_bump,
    output sme_wb_idx_t                                   wb_bump_idx,
    output logic          [          2:0]                 bump_slot,
    output logic          [SME_CHAIN-1:0]                 evb_alloc,
    output logic          [SME_CHAIN-1:0]                 evb_drop,

    // Pass to R and its column read
    output stage_t              d_out,
    output logic                rd_en,
    output logic   [ADDR_W-1:0] rd_addr
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] chain_mshr_t;

  function automatic addr_t addr_of(set_t set, way_t way);
    return {way, set};
  endfunction

  set_t d_set;
  assign d_set = d_line[SET_W-1:0];

  // Lines whose place the previous decision changed: its own line and the victim of an
  // install. The hits of C are a clock older than that decision.
  logic      moved_valid;
  sme_line_t moved_line;
  logic      moved_victim;
  sme_line_t victim_line;

  assign d_stale = (moved_valid && moved_line == d_line) ||
      (moved_victim && victim_line == d_line) ||
      (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FREE);

  // Pass at the level above the top of the region's tree
  logic above;
  assign above = d_level > levels;

  // A first miss reserves MSHRs for every level up to the top, and takes one of them
  logic       chain_room;
  sme_level_t chain_lines;
  assign chain_lines = levels + 1'b1;
  assign chain_room  = mshr_avail >= CNT_W'(chain_lines) && mshr_pick_valid[0];

  // Anchor of a search pass and the MSHRs for the levels below it, which take the
  // bank's picks from the second level up. A failed MSHR still anchors while other walks
  // or the wait lists hold it, so the new walk fails with it and its requests fail without
  // a second fetch of the bad line. With neither left, the MSHR is freed in this clock, so
  // the search waits instead.
  logic search_anchor;
  logic anchor_picks;
  always_comb begin
    search_anchor = d_way_hit || (mshr_hit && mshr_deps[mshr_hit_idx] != '1 &&
        (mshr_state[mshr_hit_idx] != SME_MSHR_FAILED || mshr_deps[mshr_hit_idx] != '0 ||
         mshr_hold[mshr_hit_idx])) ||
        (!mshr_hit && !wb_hit && !evb_hit && d_level == levels);
    anchor_level = (d_way_hit || mshr_hit) ? d_level : d_level + 1'b1;
    anchor_picks = (anchor_level <= sme_level_t'(1)) ||
        (mshr_pick_valid[anchor_level-2'd2] && mshr_pick_fresh);
  end

  // Victim way of an install, never a pinned one
  logic ins_found;
  logic ins_dirty;
  always_comb begin
    ins_found = 1'b0;
    ins_way   = '0;
    for (int unsigned k = 0; k < WAYS; k++) begin
      way_t w;
      w = d_ways.rr + way_t'(k);
      if (!ins_found && !d_ways.pin[w]) begin
        ins_found = 1'b1;
        ins_way   = w;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!d_ways.valid[w]) begin
        ins_found = 1'b1;
        ins_way   = way_t'(w);
      end
    end
    ins_dirty = d_ways.valid[ins_way] && d_ways.dirty[ins_way];
  end

  sme_line_t victim_index;
  assign wb_alloc_line = {d_ways.tag[ins_way], d_set};
  assign wb_alloc_level = d_ways.level[ins_way];
  assign victim_index = wb_alloc_line - level_base[wb_alloc_level];
  assign wb_alloc_page = SME_PAGE_W'(victim_index << (3 * wb_alloc_level));

  assign ins_set = d_set;
  assign ins_tag = d_line[SME_LINE_W-1:SET_W];
  assign ins_level = d_level;
  assign ins_dirty_new = mshr_dirty[d_mshr];
  assign ins_pin_new = pin_at_install[d_mshr];
  assign ins_unused_new = mshr_unused[d_mshr];
  assign use_set = d_set;
  assign use_way = d_way;
  assign unpin_set = d_set;

  // Tracker lookups of the line behind an install, in T and C. An install must wait for
  // them, because they read the tags before it and will meet only the MSHR.
  logic lookup_behind;
  assign lookup_behind = (t_valid && t_in == SME_CIN_TRK && t_line == d_line) ||
      (c_valid && c_in == SME_CIN_TRK && c_line == d_line);

  assign wait_info = {d_req.write, d_req.line[SME_PAGE_LINES_LOG2-1:0]};

  chain_mshr_t d_chain_mshr;

  always_comb begin
    d_chain_mshr = '0;
    d_chain_mshr[0] = d_walk_mshr;
    for (int unsigned j = 1; j < SME_CHAIN; j++) begin
      d_chain_mshr[j] = mshr_pick[j-1];
    end

    d_out = '0;
    d_out.req = d_req;
    d_out.page = d_page;
    d_out.slot = 3'(d_req.line);
    d_out.evict = bs_walk;
    d_out.set = d_set;
    d_out.way = d_way;
    rd_en = 1'b0;
    rd_addr = addr_of(d_set, d_way);
    set_dirty = 1'b0;
    dirty_set = d_set;
    dirty_way = d_way;
    ins_we = 1'b0;
    unpin_we = 1'b0;
    wait_append = 1'b0;
    wait_list = LIST_W'(LISTS - 1);
    unpin_way = d_way;
    unpin_mshr = 1'b0;
    alloc = 1'b0;
    alloc_level = '0;
    alloc_idx = d_chain_mshr;
    dep = 1'b0;
    dep_idx = '0;
    wb_alloc = 1'b0;
    mshr_bump = 1'b0;
    mshr_bump_idx = '0;
    wb_bump = 1'b0;
    wb_bump_idx = '0;
    bump_slot = sme_child_slot(d_page, int'(d_level) - 1);
    evb_alloc = '0;
    evb_drop = '0;
    install_ack = 1'b0;
    install_nack = 1'b0;
    ws_start = 1'b0;
    ws_next = 1'b0;
    ws_wait = 1'b0;
    ws_retry = 1'b0;
    ws_restart = 1'b0;
    bs_next = 1'b0;
    bs_again = 1'b0;
    bs_done = 1'b0;
    first_miss = 1'b0;
    use_we = 1'b0;
    look_valid = 1'b0;
    look_first = 1'b0;
    mshr_use = 1'b0;
    pf_issue = 1'b0;
    pf_drop = 1'b0;

    if (d_valid) begin
      case (d_in)
        SME_CIN_TRK: begin
          look_valid = !d_stale;
          if (d_stale) begin
            // Hits from before the last decision: the tracker sends it again
            d_out.op = SME_COP_AGAIN;
          end else if (d_way_hit) begin
            d_out.op = SME_COP_RSP;
            d_out.was_dirty = d_ways.dirty[d_way];
            rd_en = 1'b1;
            set_dirty = d_req.write;
            look_first = d_ways.unused[d_way];
            use_we = d_ways.unused[d_way];
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FAILED &&
                       mshr_unused[mshr_hit_idx]) begin
            // A prefetch that failed unseen logged nothing. The request comes back once
            // the MSHR is dropped and then fetches the line itself.
            d_out.op = SME_COP_AGAIN;
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FAILED) begin
            d_out.op = SME_COP_FAIL;
          end else if (mshr_hit && d_req.write && d_req.tag[0]) begin
            // A roll never waits on a fill, because a list answers only reads and
            // increments. It comes back until the line is installed.
            d_out.op = SME_COP_AGAIN;
          end else if (mshr_hit) begin
            wait_append = 1'b1;
            wait_list   = LIST_W'(mshr_hit_idx);
            look_first  = mshr_unused[mshr_hit_idx];
            mshr_use    = mshr_unused[mshr_hit_idx];
          end else if (wb_hit && wb_state[wb_hit_idx] == SME_WB_STUCK) begin
            d_out.op = SME_COP_FAIL;
          end else if (wb_hit) begin
            wait_append = 1'b1;
            wait_list   = LIST_W'(SME_MSHRS) + LIST_W'(wb_hit_idx);
          end else if (!mshr_pick_fresh) begin
            // Picks from before the last allocation
            d_out.op = SME_COP_AGAIN;
          end else if (!walk_free || !chain_room) begin
            wait_append = 1'b1;
          end else begin
            // First miss: the counter line's fetch starts now and its ancestors are
            // looked up in the passes that follow
            alloc = 1'b1;
            alloc_level[0] = 1'b1;
            alloc_idx[0] = mshr_pick[0];
            first_miss = 1'b1;
            look_first = 1'b1;
            if (d_req.write && d_req.tag[0]) begin
              d_out.op = SME_COP_AGAIN;
            end else begin
              wait_append = 1'b1;
              wait_list   = LIST_W'(mshr_pick[0]);
            end
          end
        end

        SME_CIN_PF: begin
          // Found on chip: nothing to do. A miss starts like a demand miss with an empty
          // list, or is dropped when it would leave too little room.
          if (d_stale || d_way_hit || mshr_hit || wb_hit || evb_hit) begin
            d_out.op = SME_COP_NONE;
          end else if (pf_room && mshr_pick_fresh && walk_free && chain_room) begin
            alloc = 1'b1;
            alloc_level[0] = 1'b1;
            alloc_idx[0] = mshr_pick[0];
            first_miss = 1'b1;
            pf_issue = 1'b1;
          end else begin
            pf_drop = 1'b1;
          end
        end

        SME_CIN_SEARCH: begin
          d_out.walk_slot = d_walk;
          d_out.levels = anchor_level;
          d_out.mshr = d_chain_mshr;
          d_out.slot = bump_slot;
          if (d_stale || event_valid) begin
            ws_retry = 1'b1;
          end else if (!d_clean) begin
            ws_restart = 1'b1;
          end else if (search_anchor && !anchor_picks) begin
            ws_retry = 1'b1;
          end else if (search_anchor) begin
            // Walk granted: MSHRs for every level between the counter line and the anchor
            ws_start = 1'b1;
            d_out.op = SME_COP_START;
            for (int unsigned j = 1; j < SME_CHAIN; j++) begin
              alloc_level[j] = sme_level_t'(j) < anchor_level;
            end
            alloc = alloc_level != '0;
            if (d_way_hit) begin
              d_out.anchor = SME_ANCHOR_WAY;
              rd_en = 1'b1;
            end else if (mshr_hit) begin
              d_out.anchor = SME_ANCHOR_MSHR;
              d_out.anchor_mshr = mshr_hit_idx;
              dep = 1'b1;
              dep_idx = mshr_hit_idx;
            end else begin
              d_out.anchor = SME_ANCHOR_TOP;
            end
          end else if (mshr_hit || wb_hit || evb_hit) begin
            // Held by a write-back, the eviction walk or a failed fetch
            ws_wait = 1'b1;
          end else begin
            ws_next = 1'b1;
          end
        end

        SME_CIN_INSTALL: begin
          if (mshr_state[d_mshr] == SME_MSHR_VERIFIED && mshr_deps[d_mshr] == '0 && ins_found &&
              (!ins_dirty || wb_room) && !mshr_hold[d_mshr] && !lookup_behind) begin
            install_ack = 1'b1;
            ins_we = 1'b1;
            wb_alloc = ins_dirty;
            d_out.op = SME_COP_INSTALL;
            d_out.way = ins_way;
            d_out.victim = ins_dirty;
            d_out.wb = wb_new;
            rd_en = 1'b1;
            rd_addr = addr_of(d_set, ins_way);
          end else begin
            install_nack = 1'b1;
          end
        end

        SME_CIN_BUMP: begin
          d_out.op = SME_COP_BUMPRSP;
          d_out.levels = d_level;
          d_out.slot = bump_slot;
          if (above) begin
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_TOP;
          end else if (d_stale) begin
            bs_done = 1'b1;
            evb_drop = bs_claim;
            d_out.bump = SME_BUMP_WAIT;
          end else if (event_valid) begin
            // The previous decision may have brought this line on chip, look again
            d_out.op = SME_COP_NONE;
            bs_again = 1'b1;
          end else if (d_way_hit) begin
            bs_done = 1'b1;
            d_out.op = SME_COP_BUMP;
            d_out.bump = SME_BUMP_OK;
            rd_en = 1'b1;
            set_dirty = 1'b1;
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_VERIFIED) begin
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_OK;
            d_out.src = SME_CSRC_MSHR;
            d_out.anchor_mshr = mshr_hit_idx;
            mshr_bump = 1'b1;
            mshr_bump_idx = mshr_hit_idx;
          end else if (wb_hit && wb_ok[wb_hit_idx] && (wb_state[wb_hit_idx] == SME_WB_NEEDWALK ||
                       (wb_state[wb_hit_idx] == SME_WB_WALKING && !wb_hashed[wb_hit_idx]))) begin
            // A node entry takes bumps until its own walk reads it for its tag
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_OK;
            d_out.src = SME_CSRC_WB;
            d_out.wb = wb_hit_idx;
            wb_bump = 1'b1;
            wb_bump_idx = wb_hit_idx;
          end else if (evb_hit && !mshr_hit && !wb_hit) begin
            // Another walk's buffer. The walker decides between a join and a wait, and
            // drops the claims itself if it waits.
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_JOIN;
            d_out.holder = evb_hit_walk;
          end else if (mshr_hit || wb_hit) begin
            bs_done = 1'b1;
            evb_drop = bs_claim;
            d_out.bump = SME_BUMP_WAIT;
          end else begin
            // Off chip: claim it and look one level higher
            d_out.op = SME_COP_NONE;
            bs_next = 1'b1;
            evb_alloc[d_level] = 1'b1;
          end
        end

        SME_CIN_UNPIN: begin
          // The line may have been installed by the decision before, after its tags were
          // read, or may still sit in its MSHR
          if (last_ins && moved_line == d_line) begin
            unpin_we  = 1'b1;
            unpin_way = last_way;
          end else if (d_way_hit) begin
            unpin_we = 1'b1;
          end else if (mshr_hit) begin
            unpin_mshr = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // Moved lines for the next decision
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      moved_valid  <= 1'b0;
      moved_victim <= 1'b0;
    end else begin
      moved_valid  <= alloc || (evb_alloc != '0) || ins_we;
      moved_victim <= ins_we && d_ways.valid[ins_way];
    end
  end

  always_ff @(posedge clk) begin
    moved_line  <= d_line;
    victim_line <= wb_alloc_line;
  end

endmodule
