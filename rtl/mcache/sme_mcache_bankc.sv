// Bank C of the metadata cache: counter lines and tree nodes. Every pass looks up one
// line: P picks it, T reads its set, C compares the tags and the MSHRs and buffers, D
// decides, and R, M and W read, modify and write the data. A counter-line miss takes
// an MSHR and a walk slot at once, then searches the ancestors one level per pass
// from a search table, and an eviction walk's parent bump climbs the same way.
module sme_mcache_bankc
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned META_KB = SME_META_KB_MAX,
    parameter  int unsigned ENTRY_W = 7,
    localparam int unsigned SETS    = META_KB,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned WAY_W   = $clog2(WAYS),
    localparam int unsigned TAGF_W  = SME_LINE_W - SET_W,
    localparam int unsigned CNT_W   = $clog2(SME_MSHRS + 1)
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      enable,
    input logic      enable_trk,
    input sme_geom_t geom,
    input logic      progress,

    // Tracker counter requests and responses
    input  logic                         req_valid,
    output logic                         req_ready,
    input  logic                         req_inc,
    input  logic                         req_roll,
    input  sme_line_t                    req_line,
    input  sme_keyid_t                   req_keyid,
    input  logic       [    ENTRY_W-1:0] req_entry,
    output logic                         rsp_valid,
    output logic       [    ENTRY_W-1:0] rsp_entry,
    output logic       [SME_MAJOR_W-1:0] rsp_major,
    output logic       [SME_MINOR_W-1:0] rsp_minor,
    output logic                         rsp_overflow,
    output logic                         rsp_fail,
    output sme_data_t                    rsp_line,
    output logic                         rsp_again,

    // Answers from the wait lists
    output logic                        ans_valid,
    output logic      [    ENTRY_W-1:0] ans_entry,
    output logic      [SME_MAJOR_W-1:0] ans_major,
    output logic      [SME_MINOR_W-1:0] ans_minor,
    output logic                        ans_overflow,
    output logic                        ans_fail,
    output sme_data_t                   ans_line,
    output logic                        ans_again,

    // Walker
    input  logic                                            install_valid,
    output logic                                            install_ready,
    input  sme_mshr_idx_t                                   install_mshr,
    output logic                                            install_ack,
    output logic                                            install_nack,
    input  logic                                            bump_valid,
    output logic                                            bump_ready,
    input  sme_evict_idx_t                                  bump_walk,
    input  sme_level_t                                      bump_level,
    input  sme_page_t                                       bump_page,
    output logic                                            bump_rsp_valid,
    output sme_evict_idx_t                                  bump_rsp_walk,
    output sme_page_t                                       bump_rsp_page,
    output sme_bump_e                                       bump_rsp_status,
    output sme_level_t                                      bump_rsp_anchor,
    output sme_version_t                                    bump_rsp_version,
    output sme_evict_idx_t                                  bump_rsp_holder,
    output logic                                            start_valid,
    output logic           [SME_WALK_W-1:0]                 start_walk,
    output sme_page_t                                       start_page,
    output sme_level_t                                      start_levels,
    output logic           [ SME_CHAIN-1:0][SME_MSHR_W-1:0] start_mshr,
    output sme_anchor_e                                     start_anchor,
    output sme_mshr_idx_t                                   start_anchor_mshr,
    output sme_version_t                                    start_version,
    input  logic           [ SME_WALKS-1:0]                 walk_done,
    output logic           [ SME_WALKS-1:0]                 walk_busy,

    // Lookup of one line in the MSHR file and the write-back buffer
    output sme_line_t                                        look_line,
    input  logic                                             mshr_hit,
    input  sme_mshr_idx_t                                    mshr_hit_idx,
    input  logic                                             wb_hit,
    input  sme_wb_idx_t                                      wb_hit_idx,
    input  logic                                             evb_hit,
    input  sme_evict_idx_t                                   evb_hit_walk,
    input  logic            [ SME_CHAIN-1:0]                 mshr_pick_valid,
    input  logic            [ SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr_pick,
    input  logic                                             mshr_pick_fresh,
    input  logic            [     CNT_W-1:0]                 mshr_avail,
    input  sme_mshr_state_e                                  mshr_state     [SME_MSHRS],
    input  sme_line_t                                        mshr_line      [SME_MSHRS],
    input  sme_level_t                                       mshr_level     [SME_MSHRS],
    input  sme_data_t                                        mshr_data      [SME_MSHRS],
    input  logic            [ SME_MSHRS-1:0]                 mshr_dirty,
    input  logic            [SME_DEPS_W-1:0]                 mshr_deps      [SME_MSHRS],
    input  logic                                             wb_room,
    input  sme_wb_idx_t                                      wb_new,
    input  sme_wb_state_e                                    wb_state       [   SME_WB],
    input  logic            [    SME_WB-1:0]                 wb_ok,
    input  logic            [    SME_WB-1:0]                 wb_hashed,
    input  sme_version_t                                     mshr_bumped,
    input  sme_version_t                                     wb_bumped,
    input  logic                                             mshr_freed,

    // MSHR and write-back updates
    output logic                                                     alloc,
    output logic           [          SME_CHAIN-1:0]                 alloc_level,
    output logic           [          SME_CHAIN-1:0][SME_MSHR_W-1:0] alloc_idx,
    output sme_line_t                                                alloc_chain     [SME_CHAIN],
    output logic           [              CNT_W-1:0]                 reserved,
    output logic                                                     dep,
    output sme_mshr_idx_t                                            dep_idx,
    output logic                                                     install,
    output sme_mshr_idx_t                                            install_idx,
    output logic                                                     mshr_bump,
    output sme_mshr_idx_t                                            mshr_bump_idx,
    output logic                                                     wb_bump,
    output sme_wb_idx_t                                              wb_bump_idx,
    output logic           [                    2:0]                 bump_slot,
    output sme_evict_idx_t                                           evb_walk,
    output logic           [          SME_CHAIN-1:0]                 evb_alloc,
    output sme_line_t                                                evb_line,
    output logic           [          SME_CHAIN-1:0]                 evb_drop,
    output logic                                                     wb_alloc,
    output sme_line_t                                                wb_alloc_line,
    output sme_level_t                                               wb_alloc_level,
    output sme_page_t                                                wb_alloc_page,
    output logic                                                     wb_fill,
    output sme_wb_idx_t                                              wb_fill_idx,
    output sme_data_t                                                wb_fill_data,
    output logic                                                     mshr_write,
    output sme_mshr_idx_t                                            mshr_write_idx,
    output logic           [SME_PAGE_LINES_LOG2-1:0]                 mshr_write_slot,
    output logic           [        SME_MINOR_W-1:0]                 mshr_write_minor,
    output logic           [          SME_MSHRS-1:0]                 mshr_hold,

    // Pins of counter lines waiting for re-encryption
    input logic      pin_enable,
    input logic      unpin_valid,
    input sme_line_t unpin_line,

    output logic busy
);

  localparam int unsigned DEPTH = SETS * WAYS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAGF_W-1:0] tagf_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic               write;
    sme_line_t          line;
    sme_keyid_t         keyid;
    logic [ENTRY_W-1:0] entry;
    sme_tag_t           tag;
  } req_t;

  typedef enum logic [2:0] {
    OP_NONE    = 3'd0,
    OP_RSP     = 3'd1,
    OP_FAIL    = 3'd2,
    OP_START   = 3'd3,
    OP_INSTALL = 3'd4,
    OP_BUMP    = 3'd5,
    OP_BUMPRSP = 3'd6,
    OP_AGAIN   = 3'd7
  } op_e;

  typedef enum logic [2:0] {
    IN_TRK     = 3'd0,
    IN_INSTALL = 3'd2,
    IN_BUMP    = 3'd3,
    IN_SEARCH  = 3'd4,
    IN_UNPIN   = 3'd5
  } in_e;

  // Where a bump's new version is read after D
  typedef enum logic [1:0] {
    SRC_RAM  = 2'd0,
    SRC_MSHR = 2'd1,
    SRC_WB   = 2'd2
  } src_e;

  // Ancestor search of a walk slot
  typedef enum logic [1:0] {
    WS_IDLE   = 2'd0,
    WS_PROBE  = 2'd1,
    WS_FLIGHT = 2'd2,
    WS_WAIT   = 2'd3
  } search_e;

  typedef logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] chain_mshr_t;

  // One set of tags as read in T and carried to D
  typedef struct packed {
    logic [WAYS-1:0]             valid;
    logic [WAYS-1:0]             dirty;
    logic [WAYS-1:0]             pin;
    logic [WAYS-1:0][2:0]        level;
    logic [WAYS-1:0][TAGF_W-1:0] tag;
    way_t                        rr;
  } ways_t;

  typedef struct packed {
    op_e                   op;
    req_t                  req;
    set_t                  set;
    way_t                  way;
    logic [2:0]            slot;
    logic                  victim;
    logic                  was_dirty;
    sme_wb_idx_t           wb;
    logic [SME_WALK_W-1:0] walk_slot;
    sme_page_t             page;
    sme_level_t            levels;
    chain_mshr_t           mshr;
    sme_anchor_e           anchor;
    sme_mshr_idx_t         anchor_mshr;
    sme_bump_e             bump;
    sme_evict_idx_t        evict;
    sme_evict_idx_t        holder;
    src_e                  src;
    sme_version_t          version;
  } stage_t;

  // Each helper takes the whole line and keeps its own field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(sme_line_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tagf_t tag_of(sme_line_t line);
    return line[SME_LINE_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic addr_t addr_of(set_t set, way_t way);
    return {way, set};
  endfunction

  function automatic sme_page_t page_of(sme_line_t index_mask, sme_line_t line);
    sme_line_t index;
    index = line & index_mask;
    return SME_PAGE_W'(index >> SME_PAGE_LINES_LOG2);
  endfunction

  // Tag arrays: tags and levels in a RAM row per set, the reset state in flops
  typedef struct packed {
    logic [WAYS-1:0][2:0]        level;
    logic [WAYS-1:0][TAGF_W-1:0] tag;
  } row_t;

  logic       [WAYS-1:0] tag_valid     [SETS];
  logic       [WAYS-1:0] dirty         [SETS];
  logic       [WAYS-1:0] pin           [SETS];
  way_t                  rr            [SETS];
  row_t                  row_read;
  row_t                  row_write;

  // Writes to the tag arrays in this clock, also forwarded into the sets held in C and D
  logic                  ins_we;
  set_t                  ins_set;
  way_t                  ins_way;
  logic                  ins_dirty_new;
  logic                  ins_pin_new;
  tagf_t                 ins_tag;
  sme_level_t            ins_level;
  logic                  set_dirty;
  set_t                  dirty_set;
  way_t                  dirty_way;
  logic                  undirty;
  logic                  pin_we;
  logic                  unpin_we;
  set_t                  unpin_set;
  way_t                  unpin_way;

  // The version source is spent in R
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t                m_stage;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic ways_t forward(ways_t ways, set_t set);
    ways_t next;
    next = ways;
    if (undirty && m_stage.set == set) next.dirty[m_stage.way] = 1'b0;
    if (set_dirty && dirty_set == set) next.dirty[dirty_way] = 1'b1;
    if (ins_we && ins_set == set) begin
      next.valid[ins_way] = 1'b1;
      next.dirty[ins_way] = ins_dirty_new;
      next.pin[ins_way]   = ins_pin_new;
      next.level[ins_way] = ins_level;
      next.tag[ins_way]   = ins_tag;
      next.rr             = ins_way + 1'b1;
    end
    if (pin_we && m_stage.set == set) next.pin[m_stage.way] = 1'b1;
    if (unpin_we && unpin_set == set) next.pin[unpin_way] = 1'b0;
    return next;
  endfunction


  // ---------------------------------------------------------------------------------
  // Search table and the bump in flight

  search_e                        ws_state     [SME_WALKS];
  sme_page_t                      ws_page      [SME_WALKS];
  sme_level_t                     ws_level     [SME_WALKS];
  sme_mshr_idx_t                  ws_mshr      [SME_WALKS];
  logic          [ SME_WALKS-1:0] ws_clean;

  logic                           search_valid;
  logic          [SME_WALK_W-1:0] search_pick;
  always_comb begin
    search_valid = 1'b0;
    search_pick  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (ws_state[w] == WS_PROBE) begin
        search_valid = 1'b1;
        search_pick  = SME_WALK_W'(w);
      end
    end
  end

  // An eviction walk's bump climbs one level per pass, claiming every missing level in
  // the eviction buffers as it goes so that no other walk can bring it on chip
  logic                           bs_probe;
  logic                           bs_busy;
  sme_page_t                      bs_page;
  sme_level_t                     bs_level;
  logic           [SME_CHAIN-1:0] bs_claim;
  sme_evict_idx_t                 bs_walk;

  // Unpin waiting for its pass
  logic                           up_valid;
  sme_line_t                      up_line;

  // ---------------------------------------------------------------------------------
  // P: pick one line

  logic                           sel_unpin;
  logic                           sel_bs;
  logic                           sel_search;
  logic                           sel_install;
  logic                           sel_bump;
  logic                           sel_trk;

  // A bump can ask while another walk's bump still climbs, and it then must not let a
  // tracker request in past it
  logic                           bump_go;
  assign bump_go = bump_valid && !bs_busy;

  always_comb begin
    sel_unpin = 1'b0;
    sel_bs = 1'b0;
    sel_search = 1'b0;
    sel_install = 1'b0;
    sel_bump = 1'b0;
    sel_trk = 1'b0;
    if (enable) begin
      if (up_valid) begin
        sel_unpin = 1'b1;
      end else if (bs_probe) begin
        sel_bs = 1'b1;
      end else if (search_valid) begin
        sel_search = 1'b1;
      end else if (install_valid) begin
        sel_install = 1'b1;
      end else if (bump_go) begin
        sel_bump = 1'b1;
      end else if (enable_trk && req_valid) begin
        sel_trk = 1'b1;
      end
    end
  end

  assign req_ready = enable && enable_trk && !up_valid && !bs_probe && !search_valid &&
      !install_valid && !bump_go;
  assign install_ready = sel_install;
  assign bump_ready = sel_bump;

  req_t       p_req;
  sme_page_t  p_page;
  sme_level_t p_level;
  sme_line_t  p_line;
  in_e        p_in;
  always_comb begin
    p_req = '0;
    p_req.write = req_inc;
    p_req.line = req_line;
    p_req.keyid = req_keyid;
    p_req.entry = req_entry;
    // A counter request has no tag, so a roll rides in the tag field
    p_req.tag = SME_TAG_W'(req_roll);

    p_in = IN_TRK;
    p_page = page_of(geom.index_mask, p_req.line);
    p_level = '0;
    if (sel_unpin) begin
      p_in = IN_UNPIN;
    end else if (sel_bs) begin
      p_in = IN_BUMP;
      p_page = bs_page;
      p_level = bs_level;
    end else if (sel_search) begin
      p_in = IN_SEARCH;
      p_page = ws_page[search_pick];
      p_level = ws_level[search_pick];
    end else if (sel_install) begin
      p_in = IN_INSTALL;
      p_level = mshr_level[install_mshr];
    end else if (sel_bump) begin
      p_in = IN_BUMP;
      p_page = bump_page;
      p_level = bump_level + 1'b1;
    end

    if (sel_unpin) p_line = up_line;
    else if (sel_install) p_line = mshr_line[install_mshr];
    else p_line = sme_chain_line(geom, p_page, int'(p_level));
  end

  // ---------------------------------------------------------------------------------
  // T: read the set

  logic                           t_valid;
  in_e                            t_in;
  req_t                           t_req;
  sme_page_t                      t_page;
  sme_level_t                     t_level;
  sme_line_t                      t_line;
  logic          [SME_WALK_W-1:0] t_walk;
  sme_mshr_idx_t                  t_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= sel_unpin || sel_bs || sel_search || sel_install || sel_bump || sel_trk;
    end
  end

  always_ff @(posedge clk) begin
    t_in <= p_in;
    t_req <= p_req;
    t_page <= p_page;
    t_level <= p_level;
    t_line <= p_line;
    t_walk <= search_pick;
    t_mshr <= install_mshr;
  end

  // The row was read at the end of P, so it misses an install of that clock
  logic       last_ins;
  set_t       last_set;
  way_t       last_way;
  tagf_t      last_tag;
  sme_level_t last_level;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_ins <= 1'b0;
    end else begin
      last_ins <= ins_we;
    end
    last_set   <= ins_set;
    last_way   <= ins_way;
    last_tag   <= ins_tag;
    last_level <= ins_level;
  end

  ways_t t_ways;
  always_comb begin
    set_t s;
    s = set_of(t_line);
    t_ways.valid = tag_valid[s];
    t_ways.dirty = dirty[s];
    t_ways.pin = pin[s];
    t_ways.rr = rr[s];
    t_ways.level = row_read.level;
    t_ways.tag = row_read.tag;
    if (last_ins && last_set == s) begin
      t_ways.level[last_way] = last_level;
      t_ways.tag[last_way]   = last_tag;
    end
  end

  // ---------------------------------------------------------------------------------
  // C: tag compare here, MSHR and buffer compares next door

  logic                           c_valid;
  in_e                            c_in;
  req_t                           c_req;
  sme_page_t                      c_page;
  sme_level_t                     c_level;
  sme_line_t                      c_line;
  logic          [SME_WALK_W-1:0] c_walk;
  sme_mshr_idx_t                  c_mshr;
  ways_t                          c_ways;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= t_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_in <= t_in;
    c_req <= t_req;
    c_page <= t_page;
    c_level <= t_level;
    c_line <= t_line;
    c_walk <= t_walk;
    c_mshr <= t_mshr;
    c_ways <= forward(t_ways, set_of(t_line));
  end

  assign look_line = c_line;

  logic                           d_valid;
  in_e                            d_in;
  req_t                           d_req;
  sme_page_t                      d_page;
  sme_level_t                     d_level;
  sme_line_t                      d_line;
  logic          [SME_WALK_W-1:0] d_walk;
  sme_mshr_idx_t                  d_mshr;
  ways_t                          d_ways;
  logic                           d_way_hit;
  way_t                           d_way;
  sme_line_t                      d_chain   [SME_CHAIN];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= c_valid;
    end
  end

  always_ff @(posedge clk) begin
    d_in <= c_in;
    d_req <= c_req;
    d_page <= c_page;
    d_level <= c_level;
    d_line <= c_line;
    d_walk <= c_walk;
    d_mshr <= c_mshr;
    d_ways <= forward(c_ways, set_of(c_line));
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      d_chain[j] <= sme_chain_line(geom, c_page, j);
    end
    d_way_hit <= 1'b0;
    d_way <= '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (c_ways.valid[w] && c_ways.tag[w] == tag_of(c_line)) begin
        d_way_hit <= 1'b1;
        d_way <= way_t'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // D: decide

  set_t d_set;
  assign d_set = set_of(d_line);

  // Lines whose place the previous decision changed: its own line and the victim of an
  // install. The hits of C are a clock older than that decision.
  logic      moved_valid;
  sme_line_t moved_line;
  logic      moved_victim;
  sme_line_t victim_line;

  logic      d_stale;
  assign d_stale = (moved_valid && moved_line == d_line) ||
      (moved_victim && victim_line == d_line) ||
      (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FREE);

  // Pass at the level above the top of the region's tree
  logic above;
  assign above = d_level > geom.levels;

  // Free walk slot
  logic                  walk_free;
  logic [SME_WALK_W-1:0] walk_new;
  always_comb begin
    walk_free = 1'b0;
    walk_new  = '0;
    for (int w = SME_DEMAND_WALKS - 1; w >= 0; w--) begin
      if (!walk_busy[w]) begin
        walk_free = 1'b1;
        walk_new  = SME_WALK_W'(w);
      end
    end
  end

  // A first miss reserves MSHRs for every level up to the top, and takes one of them
  logic       chain_room;
  sme_level_t chain_lines;
  assign chain_lines = geom.levels + 1'b1;
  assign chain_room  = mshr_avail >= CNT_W'(chain_lines) && mshr_pick_valid[0];

  // Node lines that the previous decision brought on chip (the levels of a walk grant or
  // a bump's claim). A search that already passed one of them as off chip starts again.
  logic       event_valid;
  sme_page_t  event_page;
  sme_level_t event_low;
  sme_level_t event_high;

  // Anchor of a search pass and the MSHRs for the levels below it, which take the
  // bank's picks from the second level up. A failed MSHR still anchors while other walks
  // hold it, so the new walk fails with it and its requests fail without a second fetch
  // of the bad line. With no walk left on it, the MSHR is freed in this clock, so the
  // search waits instead.
  logic       search_anchor;
  sme_level_t anchor_level;
  logic       anchor_picks;
  always_comb begin
    search_anchor = d_way_hit || (mshr_hit && mshr_deps[mshr_hit_idx] != '1 &&
        (mshr_state[mshr_hit_idx] != SME_MSHR_FAILED || mshr_deps[mshr_hit_idx] != '0)) ||
        (!mshr_hit && !wb_hit && !evb_hit && d_level == geom.levels);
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

  sme_line_t  vic_line;
  sme_level_t vic_level;
  sme_line_t  vic_index;
  assign vic_line = {d_ways.tag[ins_way], d_set};
  assign vic_level = d_ways.level[ins_way];
  assign vic_index = vic_line - geom.level_base[vic_level];

  assign ins_set = d_set;
  assign ins_tag = tag_of(d_line);
  assign ins_level = d_level;
  assign ins_dirty_new = mshr_dirty[d_mshr];
  assign unpin_set = d_set;

  // Tracker lookups of the line behind an install, in T and C. An install must wait for
  // them, because they read the tags before it and will meet only the MSHR.
  logic lookup_behind;
  assign lookup_behind = (t_valid && t_in == IN_TRK && t_line == d_line) ||
      (c_valid && c_in == IN_TRK && c_line == d_line);

  // Wait lists
  localparam int unsigned LISTS = SME_MSHRS + SME_WB + 1;
  localparam int unsigned LIST_W = $clog2(LISTS);
  logic                         wait_append;
  logic [           LIST_W-1:0] wait_list;
  logic [SME_PAGE_LINES_LOG2:0] wait_info;
  logic [        SME_MSHRS-1:0] pin_at_install;
  logic                         unpin_mshr;
  logic                         ans_busy;
  assign wait_info   = {d_req.write, d_req.line[SME_PAGE_LINES_LOG2-1:0]};
  assign ins_pin_new = pin_at_install[d_mshr];

  // Search table updates of this decision
  logic        ws_start;
  logic        ws_next;
  logic        ws_wait;
  logic        ws_retry;
  logic        ws_restart;
  logic        bs_next;
  logic        bs_again;
  logic        bs_done;
  logic        first_miss;
  chain_mshr_t d_chain_mshr;

  stage_t      d_out;
  logic        rd_en;
  addr_t       rd_addr;
  logic        ack;
  logic        nack;

  always_comb begin
    d_chain_mshr = '0;
    d_chain_mshr[0] = ws_mshr[d_walk];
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
    ack = 1'b0;
    nack = 1'b0;
    ws_start = 1'b0;
    ws_next = 1'b0;
    ws_wait = 1'b0;
    ws_retry = 1'b0;
    ws_restart = 1'b0;
    bs_next = 1'b0;
    bs_again = 1'b0;
    bs_done = 1'b0;
    first_miss = 1'b0;

    if (d_valid) begin
      case (d_in)
        IN_TRK: begin
          if (d_stale) begin
            // Hits from before the last decision: the tracker sends it again
            d_out.op = OP_AGAIN;
          end else if (d_way_hit) begin
            d_out.op = OP_RSP;
            d_out.was_dirty = d_ways.dirty[d_way];
            rd_en = 1'b1;
            set_dirty = d_req.write;
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FAILED) begin
            d_out.op = OP_FAIL;
          end else if (mshr_hit && d_req.write && d_req.tag[0]) begin
            // A roll never waits on a fill; it comes back once the line is installed
            d_out.op = OP_AGAIN;
          end else if (mshr_hit) begin
            wait_append = 1'b1;
            wait_list   = LIST_W'(mshr_hit_idx);
          end else if (wb_hit && wb_state[wb_hit_idx] == SME_WB_STUCK) begin
            d_out.op = OP_FAIL;
          end else if (wb_hit) begin
            wait_append = 1'b1;
            wait_list   = LIST_W'(SME_MSHRS) + LIST_W'(wb_hit_idx);
          end else if (!mshr_pick_fresh) begin
            // Picks from before the last allocation
            d_out.op = OP_AGAIN;
          end else if (!walk_free || !chain_room) begin
            wait_append = 1'b1;
          end else begin
            // First miss: the counter line's fetch starts now and its ancestors are
            // looked up in the passes that follow
            alloc = 1'b1;
            alloc_level[0] = 1'b1;
            alloc_idx[0] = mshr_pick[0];
            first_miss = 1'b1;
            wait_append = 1'b1;
            wait_list = LIST_W'(mshr_pick[0]);
          end
        end

        IN_SEARCH: begin
          d_out.walk_slot = d_walk;
          d_out.levels = anchor_level;
          d_out.mshr = d_chain_mshr;
          d_out.slot = bump_slot;
          if (d_stale || event_valid) begin
            ws_retry = 1'b1;
          end else if (!ws_clean[d_walk]) begin
            ws_restart = 1'b1;
          end else if (search_anchor && !anchor_picks) begin
            ws_retry = 1'b1;
          end else if (search_anchor) begin
            // Walk granted: MSHRs for every level between the counter line and the anchor
            ws_start = 1'b1;
            d_out.op = OP_START;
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

        IN_INSTALL: begin
          if (mshr_state[d_mshr] == SME_MSHR_VERIFIED && mshr_deps[d_mshr] == '0 && ins_found &&
              (!ins_dirty || wb_room) && !mshr_hold[d_mshr] && !lookup_behind) begin
            ack = 1'b1;
            ins_we = 1'b1;
            wb_alloc = ins_dirty;
            d_out.op = OP_INSTALL;
            d_out.way = ins_way;
            d_out.victim = ins_dirty;
            d_out.wb = wb_new;
            rd_en = 1'b1;
            rd_addr = addr_of(d_set, ins_way);
          end else begin
            nack = 1'b1;
          end
        end

        IN_BUMP: begin
          d_out.op = OP_BUMPRSP;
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
            d_out.op = OP_NONE;
            bs_again = 1'b1;
          end else if (d_way_hit) begin
            bs_done = 1'b1;
            d_out.op = OP_BUMP;
            d_out.bump = SME_BUMP_OK;
            rd_en = 1'b1;
            set_dirty = 1'b1;
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_VERIFIED) begin
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_OK;
            d_out.src = SRC_MSHR;
            d_out.anchor_mshr = mshr_hit_idx;
            mshr_bump = 1'b1;
            mshr_bump_idx = mshr_hit_idx;
          end else if (wb_hit && wb_ok[wb_hit_idx] && (wb_state[wb_hit_idx] == SME_WB_NEEDWALK ||
                       (wb_state[wb_hit_idx] == SME_WB_WALKING && !wb_hashed[wb_hit_idx]))) begin
            // A node entry takes bumps until its own walk reads it for its tag
            bs_done = 1'b1;
            d_out.bump = SME_BUMP_OK;
            d_out.src = SRC_WB;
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
            d_out.op = OP_NONE;
            bs_next = 1'b1;
            evb_alloc[d_level] = 1'b1;
          end
        end

        IN_UNPIN: begin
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

  assign install_ack = ack;
  assign install_nack = nack;
  assign install_idx = d_mshr;
  assign install = ins_we;
  assign alloc_chain = d_chain;
  assign evb_line = d_line;
  assign evb_walk = bs_walk;

  assign wb_alloc_line = vic_line;
  assign wb_alloc_level = vic_level;
  assign wb_alloc_page = SME_PAGE_W'(vic_index << (3 * vic_level));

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
    victim_line <= vic_line;
  end

  // Node events for the next clock
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      event_valid <= 1'b0;
    end else begin
      event_valid <= (ws_start && alloc) || (evb_alloc != '0);
    end
  end

  always_ff @(posedge clk) begin
    event_page <= d_page;
    event_low  <= ws_start ? sme_level_t'(1) : d_level;
    event_high <= ws_start ? anchor_level - 1'b1 : d_level;
  end

  // Searches that passed an event's line as off chip. Two pages share their chain line
  // at a level exactly when their page numbers agree above that level's bits, and
  // sharing one level means sharing every level above it.
  logic [SME_WALKS-1:0] passed;
  always_comb begin
    for (int unsigned w = 0; w < SME_WALKS; w++) begin
      sme_level_t probed;
      sme_level_t shared;
      sme_page_t  differ;
      probed = ws_level[w] - 1'b1;
      shared = (probed < event_high) ? probed : event_high;
      differ = ws_page[w] ^ event_page;
      passed[w] = event_valid && ws_state[w] != WS_IDLE && shared >= event_low &&
          (differ >> (3 * shared)) == '0;
    end
  end

  // Search table, reservations and the bump in flight
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        ws_state[w] <= WS_IDLE;
        ws_level[w] <= sme_level_t'(1);
      end
      ws_clean  <= '0;
      walk_busy <= '0;
      reserved  <= '0;
      bs_probe  <= 1'b0;
      bs_busy   <= 1'b0;
      bs_claim  <= '0;
      up_valid  <= 1'b0;
    end else begin
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        if (ws_state[w] == WS_WAIT && progress) ws_state[w] <= WS_PROBE;
        if (walk_done[w]) walk_busy[w] <= 1'b0;
        // The search starts again at its next decision, because a pass of it may be
        // leaving P in this clock with the old level
        if (passed[w]) ws_clean[w] <= 1'b0;
      end
      if (sel_search) ws_state[search_pick] <= WS_FLIGHT;
      if (first_miss) begin
        walk_busy[walk_new] <= 1'b1;
        ws_state[walk_new]  <= WS_PROBE;
        ws_clean[walk_new]  <= 1'b1;
      end
      if (ws_next || ws_retry || ws_restart) ws_state[d_walk] <= WS_PROBE;
      if (ws_restart) ws_clean[d_walk] <= 1'b1;
      if (first_miss) ws_level[walk_new] <= sme_level_t'(1);
      if (ws_next) ws_level[d_walk] <= d_level + 1'b1;
      if (ws_restart) ws_level[d_walk] <= sme_level_t'(1);
      if (ws_wait) ws_state[d_walk] <= WS_WAIT;
      if (ws_start) ws_state[d_walk] <= WS_IDLE;

      // A first miss reserves the levels above the counter line, and the walk grant
      // takes what it needs of them and gives back the rest
      if (first_miss) reserved <= reserved + CNT_W'(geom.levels);
      if (ws_start) reserved <= reserved - CNT_W'(geom.levels);

      if (sel_bump) begin
        bs_busy  <= 1'b1;
        bs_claim <= '0;
      end
      if (sel_bs) bs_probe <= 1'b0;
      if (bs_next || bs_again) bs_probe <= 1'b1;
      if (bs_next) bs_claim[d_level] <= 1'b1;
      if (bs_done) bs_busy <= 1'b0;

      if (unpin_valid) up_valid <= 1'b1;
      else if (sel_unpin) up_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_miss) begin
      ws_page[walk_new] <= d_page;
      ws_mshr[walk_new] <= mshr_pick[0];
    end
    if (sel_bump) begin
      bs_page  <= bump_page;
      bs_level <= bump_level + 1'b1;
      bs_walk  <= bump_walk;
    end
    if (bs_next) bs_level <= d_level + 1'b1;
    if (unpin_valid) up_line <= unpin_line;
  end

  // ---------------------------------------------------------------------------------
  // Data array, R, M and W

  sme_data_t rd_data;
  logic      wr_en;
  addr_t     wr_addr;
  sme_data_t wr_data;

  sme_mcache_lines #(
      .DEPTH(DEPTH)
  ) u_lines (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  ({SME_COLS{wr_en}}),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic      m_write;
  sme_data_t m_new;

  stage_t    r_stage;
  sme_data_t r_install;
  sme_data_t m_install;
  sme_data_t m_ram;

  logic      w_valid;
  set_t      w_set;
  way_t      w_way;
  sme_data_t w_data;
  logic      h1_valid;
  set_t      h1_set;
  way_t      h1_way;
  sme_data_t h1_data;
  logic      h2_valid;
  set_t      h2_set;
  way_t      h2_way;
  sme_data_t h2_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid  <= 1'b0;
      h1_valid <= 1'b0;
      h2_valid <= 1'b0;
    end else begin
      w_valid  <= m_write;
      h1_valid <= w_valid;
      h2_valid <= h1_valid;
    end
  end

  // MSHR line of an install, an AND-OR of one-hot selects
  sme_data_t install_read;
  always_comb begin
    install_read = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      install_read = install_read | (mshr_data[x] & {SME_DATA_W{d_mshr == SME_MSHR_W'(x)}});
    end
  end

  // A bump in an MSHR or write-back entry lands at the end of D, and the entry registers
  // the new version for R
  sme_version_t r_version;
  always_comb begin
    case (r_stage.src)
      SRC_MSHR: r_version = mshr_bumped;
      SRC_WB:   r_version = wb_bumped;
      default:  r_version = r_stage.version;
    endcase
  end

  always_ff @(posedge clk) begin
    r_stage <= d_out;
    r_install <= install_read;
    m_stage <= r_stage;
    m_stage.version <= r_version;
    m_install <= r_install;
    m_ram <= rd_data;
    w_set <= m_stage.set;
    w_way <= m_stage.way;
    w_data <= m_new;
    h1_set <= w_set;
    h1_way <= w_way;
    h1_data <= w_data;
    h2_set <= h1_set;
    h2_way <= h1_way;
    h2_data <= h1_data;
    if (!rst_n) begin
      r_stage.op <= OP_NONE;
      m_stage.op <= OP_NONE;
    end
  end

  assign wr_en   = w_valid;
  assign wr_addr = addr_of(w_set, w_way);
  assign wr_data = w_data;

  // The RAM misses the writes of the three clocks since the read, so the line comes
  // from the youngest of them
  sme_data_t       m_line;
  sme_data_t       m_source[4];
  logic      [3:0] m_pick;
  always_comb begin
    m_source[0] = m_ram;
    m_source[1] = h2_data;
    m_source[2] = h1_data;
    m_source[3] = w_data;
    m_pick = 4'b0001;
    if (h2_valid && h2_set == m_stage.set && h2_way == m_stage.way) m_pick = 4'b0010;
    if (h1_valid && h1_set == m_stage.set && h1_way == m_stage.way) m_pick = 4'b0100;
    if (w_valid && w_set == m_stage.set && w_way == m_stage.way) m_pick = 4'b1000;
    m_line = '0;
    for (int unsigned k = 0; k < 4; k++) m_line = m_line | (m_source[k] & {SME_DATA_W{m_pick[k]}});
  end

  // Major and version increments of every source, ahead of the pick, so that no wide
  // increment follows the forwarding select
  logic         [SME_MAJOR_W-1:0] m_major_up;
  sme_version_t                   m_version_up;
  always_comb begin
    m_major_up   = '0;
    m_version_up = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      m_major_up = m_major_up |
          ((m_source[k][SME_CTR_MAJOR_LSB+:SME_MAJOR_W] + 1'b1) & {SME_MAJOR_W{m_pick[k]}});
      m_version_up = m_version_up | (sme_version_next(sme_node_version(m_source[k], m_stage.slot)) &
                                     {SME_VERSION_W{m_pick[k]}});
    end
  end

  // Modify
  logic [        SME_MINOR_W-1:0] m_minor;
  logic [        SME_MAJOR_W-1:0] m_major;
  logic                           m_overflow;
  logic                           m_roll;
  logic [SME_PAGE_LINES_LOG2-1:0] m_line_idx;

  always_comb begin
    m_line_idx = m_stage.req.line[SME_PAGE_LINES_LOG2-1:0];
    m_minor = m_line[SME_MINOR_W*m_line_idx+:SME_MINOR_W];
    m_major = m_line[SME_CTR_MAJOR_LSB+:SME_MAJOR_W];
    m_roll = m_stage.req.write && m_stage.req.tag[0];
    m_overflow = m_stage.req.write && !m_roll && (m_minor == '1);
    m_write = 1'b0;
    m_new = m_line;
    case (m_stage.op)
      OP_RSP: begin
        if (m_roll) begin
          m_write = 1'b1;
          m_new[SME_CTR_MINOR_LSB+:SME_CTR_MAJOR_LSB] = '0;
          m_new[SME_CTR_MAJOR_LSB+:SME_MAJOR_W] = m_major_up;
        end else if (m_stage.req.write && !m_overflow) begin
          m_write = 1'b1;
          m_new[SME_MINOR_W*m_line_idx+:SME_MINOR_W] = m_minor + 1'b1;
        end
      end
      OP_INSTALL: begin
        m_write = 1'b1;
        m_new   = m_install;
      end
      OP_BUMP: begin
        m_write = 1'b1;
        m_new[SME_VERSION_W*m_stage.slot+:SME_VERSION_W] = m_version_up;
      end
      default: ;
    endcase
  end

  // An overflow changes nothing, so it takes back the dirty bit that its lookup set,
  // unless the line was dirty before or a younger write or install in R has set it again
  always_comb begin
    undirty = m_stage.op == OP_RSP && m_overflow && !m_stage.was_dirty;
    if (r_stage.set == m_stage.set && r_stage.way == m_stage.way &&
        ((r_stage.op == OP_RSP && r_stage.req.write) || r_stage.op == OP_INSTALL ||
         r_stage.op == OP_BUMP)) begin
      undirty = 1'b0;
    end
  end

  // Counter responses, registered
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= (m_stage.op == OP_RSP) || (m_stage.op == OP_FAIL) || (m_stage.op == OP_AGAIN);
    end
    rsp_entry <= m_stage.req.entry;
    rsp_major <= m_major;
    rsp_minor <= m_stage.req.write && !m_overflow && !m_roll ? m_minor + 1'b1 : m_minor;
    rsp_overflow <= (m_stage.op == OP_RSP) && m_overflow;
    rsp_fail <= (m_stage.op == OP_FAIL);
    rsp_again <= (m_stage.op == OP_AGAIN);
    rsp_line <= m_line;
  end

  // Walk start
  assign start_valid = (m_stage.op == OP_START);
  assign start_walk = m_stage.walk_slot;
  assign start_page = m_stage.page;
  assign start_levels = m_stage.levels;
  assign start_mshr = m_stage.mshr;
  assign start_anchor = m_stage.anchor;
  assign start_anchor_mshr = m_stage.anchor_mshr;
  assign start_version = sme_node_version(m_line, m_stage.slot);

  // Bump result
  assign bump_rsp_valid = (m_stage.op == OP_BUMP) || (m_stage.op == OP_BUMPRSP);
  assign bump_rsp_walk = m_stage.evict;
  assign bump_rsp_page = m_stage.page;
  assign bump_rsp_status = m_stage.bump;
  assign bump_rsp_holder = m_stage.holder;
  assign bump_rsp_anchor = m_stage.levels;
  assign bump_rsp_version = (m_stage.op == OP_BUMP) ? m_version_up : m_stage.version;

  // Victim copy to its write-back entry
  assign wb_fill = (m_stage.op == OP_INSTALL) && m_stage.victim;
  assign wb_fill_idx = m_stage.wb;
  assign wb_fill_data = m_line;


  assign pin_we = pin_enable && m_stage.op == OP_RSP && m_overflow;

  assign busy = t_valid || c_valid || d_valid || (r_stage.op != OP_NONE) ||
      (m_stage.op != OP_NONE) || w_valid || up_valid || bs_busy || (walk_busy != '0) ||
      ans_busy;

  // ---------------------------------------------------------------------------------
  // Wait lists and their answers

  sme_mcache_bankc_ans #(
      .ENTRY_W(ENTRY_W)
  ) u_ans (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .append          (wait_append),
      .append_list     (wait_list),
      .append_entry    (d_req.entry),
      .append_info     (wait_info),
      .mshr_state      (mshr_state),
      .mshr_data       (mshr_data),
      .wb_state        (wb_state),
      .mshr_freed      (mshr_freed),
      .walk_done       (walk_done),
      .pin_enable      (pin_enable),
      .unpin           (unpin_mshr),
      .unpin_idx       (mshr_hit_idx),
      .pin_at_install  (pin_at_install),
      .mshr_write      (mshr_write),
      .mshr_write_idx  (mshr_write_idx),
      .mshr_write_slot (mshr_write_slot),
      .mshr_write_minor(mshr_write_minor),
      .mshr_hold       (mshr_hold),
      .ans_valid       (ans_valid),
      .ans_entry       (ans_entry),
      .ans_major       (ans_major),
      .ans_minor       (ans_minor),
      .ans_overflow    (ans_overflow),
      .ans_fail        (ans_fail),
      .ans_line        (ans_line),
      .ans_again       (ans_again),
      .busy            (ans_busy)
  );

  // ---------------------------------------------------------------------------------
  // Tag array writes

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        tag_valid[s] <= '0;
        dirty[s] <= '0;
        pin[s] <= '0;
        rr[s] <= '0;
      end
    end else begin
      if (undirty) dirty[m_stage.set][m_stage.way] <= 1'b0;
      if (set_dirty) dirty[dirty_set][dirty_way] <= 1'b1;
      if (ins_we) begin
        tag_valid[ins_set][ins_way] <= 1'b1;
        dirty[ins_set][ins_way] <= ins_dirty_new;
        pin[ins_set][ins_way] <= ins_pin_new;
        rr[ins_set] <= ins_way + 1'b1;
      end
      if (pin_we) pin[m_stage.set][m_stage.way] <= 1'b1;
      if (unpin_we) pin[unpin_set][unpin_way] <= 1'b0;
    end
  end

  // An install writes its whole row, from the set that D holds
  always_comb begin
    row_write.level = d_ways.level;
    row_write.tag = d_ways.tag;
    row_write.level[ins_way] = ins_level;
    row_write.tag[ins_way] = ins_tag;
  end

  sme_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(row_t))
  ) u_tags (
      .clk    (clk),
      .wr_en  (ins_we),
      .wr_addr(ins_set),
      .wr_data(row_write),
      .rd_en  (1'b1),
      .rd_addr(set_of(p_line)),
      .rd_data(row_read)
  );

endmodule
