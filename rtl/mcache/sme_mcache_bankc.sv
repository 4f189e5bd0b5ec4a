// Bank C of the metadata cache: counter lines and tree nodes. Every pass looks up one
// line: P picks it, T reads its set, C compares the tags and the MSHRs and buffers, D
// decides, and R, M and W read, modify and write the data. A counter-line miss takes
// an MSHR and a walk slot at once, then searches the ancestors one level per pass
// from a search table, and an eviction walk's parent bump climbs the same way.
module sme_mcache_bankc
  import sme_pkg::*;
  import sme_meta_pkg::*;
  import sme_mcache_bankc_pkg::*;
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
    IN_TRK     = 3'd0,
    IN_INSTALL = 3'd2,
    IN_BUMP    = 3'd3,
    IN_SEARCH  = 3'd4,
    IN_UNPIN   = 3'd5
  } in_e;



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
    sme_cop_e              op;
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
    sme_csrc_e             src;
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

  // Writes to the tag arrays in this clock, also forwarded into the sets held in C and D
  logic       ins_we;
  set_t       ins_set;
  way_t       ins_way;
  logic       ins_dirty_new;
  logic       ins_pin_new;
  tagf_t      ins_tag;
  sme_level_t ins_level;
  logic       set_dirty;
  set_t       dirty_set;
  way_t       dirty_way;
  logic       undirty;
  logic       pin_we;
  logic       unpin_we;
  set_t       unpin_set;
  way_t       unpin_way;

  set_t       m_set;
  way_t       m_way;

  function automatic ways_t forward(ways_t ways, set_t set);
    ways_t next;
    next = ways;
    if (undirty && m_set == set) next.dirty[m_way] = 1'b0;
    if (set_dirty && dirty_set == set) next.dirty[dirty_way] = 1'b1;
    if (ins_we && ins_set == set) begin
      next.valid[ins_way] = 1'b1;
      next.dirty[ins_way] = ins_dirty_new;
      next.pin[ins_way]   = ins_pin_new;
      next.level[ins_way] = ins_level;
      next.tag[ins_way]   = ins_tag;
      next.rr             = ins_way + 1'b1;
    end
    if (pin_we && m_set == set) next.pin[m_way] = 1'b1;
    if (unpin_we && unpin_set == set) next.pin[unpin_way] = 1'b0;
    return next;
  endfunction


  // ---------------------------------------------------------------------------------
  // Search table and the bump in flight

  logic                            search_valid;
  logic           [SME_WALK_W-1:0] search_pick;
  sme_page_t                       search_page;
  sme_level_t                      search_level;
  logic                            bs_probe;
  logic                            bs_busy;
  sme_page_t                       bs_page;
  sme_level_t                      bs_level;
  logic           [ SME_CHAIN-1:0] bs_claim;
  sme_evict_idx_t                  bs_walk;
  logic                            walk_free;
  logic                            d_clean;
  sme_mshr_idx_t                   d_walk_mshr;

  // Unpin waiting for its pass
  logic                            up_valid;
  sme_line_t                       up_line;

  // ---------------------------------------------------------------------------------
  // P: pick one line

  logic                            sel_unpin;
  logic                            sel_bs;
  logic                            sel_search;
  logic                            sel_install;
  logic                            sel_bump;
  logic                            sel_trk;

  // A bump can ask while another walk's bump still climbs, and it then must not let a
  // tracker request in past it
  logic                            bump_go;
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

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      up_valid <= 1'b0;
    end else if (unpin_valid) begin
      up_valid <= 1'b1;
    end else if (sel_unpin) begin
      up_valid <= 1'b0;
    end
    if (unpin_valid) up_line <= unpin_line;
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
      p_page = search_page;
      p_level = search_level;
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

  logic                           last_ins;
  way_t                           last_way;
  ways_t                          t_ways;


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

  // A first miss reserves MSHRs for every level up to the top, and takes one of them
  logic       chain_room;
  sme_level_t chain_lines;
  assign chain_lines = geom.levels + 1'b1;
  assign chain_room  = mshr_avail >= CNT_W'(chain_lines) && mshr_pick_valid[0];

  // Node lines that the previous decision brought on chip (the levels of a walk grant or
  // a bump's claim). A search that already passed one of them as off chip starts again.
  logic       event_valid;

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
            d_out.op = SME_COP_AGAIN;
          end else if (d_way_hit) begin
            d_out.op = SME_COP_RSP;
            d_out.was_dirty = d_ways.dirty[d_way];
            rd_en = 1'b1;
            set_dirty = d_req.write;
          end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FAILED) begin
            d_out.op = SME_COP_FAIL;
          end else if (mshr_hit && d_req.write && d_req.tag[0]) begin
            // A roll never waits on a fill, because a list answers only reads and
            // increments. It comes back until the line is installed.
            d_out.op = SME_COP_AGAIN;
          end else if (mshr_hit) begin
            wait_append = 1'b1;
            wait_list   = LIST_W'(mshr_hit_idx);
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
            if (d_req.write && d_req.tag[0]) begin
              d_out.op = SME_COP_AGAIN;
            end else begin
              wait_append = 1'b1;
              wait_list   = LIST_W'(mshr_pick[0]);
            end
          end
        end

        IN_SEARCH: begin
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

        IN_INSTALL: begin
          if (mshr_state[d_mshr] == SME_MSHR_VERIFIED && mshr_deps[d_mshr] == '0 && ins_found &&
              (!ins_dirty || wb_room) && !mshr_hold[d_mshr] && !lookup_behind) begin
            ack = 1'b1;
            ins_we = 1'b1;
            wb_alloc = ins_dirty;
            d_out.op = SME_COP_INSTALL;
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

  // ---------------------------------------------------------------------------------
  // Data array, R, M and W

  logic data_busy;

  sme_mcache_bankc_data #(
      .stage_t(stage_t),
      .ENTRY_W(ENTRY_W),
      .SETS   (SETS)
  ) u_data (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .d_out            (d_out),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .d_mshr           (d_mshr),
      .mshr_data        (mshr_data),
      .mshr_bumped      (mshr_bumped),
      .wb_bumped        (wb_bumped),
      .pin_enable       (pin_enable),
      .undirty          (undirty),
      .pin_we           (pin_we),
      .m_set            (m_set),
      .m_way            (m_way),
      .rsp_valid        (rsp_valid),
      .rsp_entry        (rsp_entry),
      .rsp_major        (rsp_major),
      .rsp_minor        (rsp_minor),
      .rsp_overflow     (rsp_overflow),
      .rsp_fail         (rsp_fail),
      .rsp_line         (rsp_line),
      .rsp_again        (rsp_again),
      .start_valid      (start_valid),
      .start_walk       (start_walk),
      .start_page       (start_page),
      .start_levels     (start_levels),
      .start_mshr       (start_mshr),
      .start_anchor     (start_anchor),
      .start_anchor_mshr(start_anchor_mshr),
      .start_version    (start_version),
      .bump_rsp_valid   (bump_rsp_valid),
      .bump_rsp_walk    (bump_rsp_walk),
      .bump_rsp_page    (bump_rsp_page),
      .bump_rsp_status  (bump_rsp_status),
      .bump_rsp_anchor  (bump_rsp_anchor),
      .bump_rsp_version (bump_rsp_version),
      .bump_rsp_holder  (bump_rsp_holder),
      .wb_fill          (wb_fill),
      .wb_fill_idx      (wb_fill_idx),
      .wb_fill_data     (wb_fill_data),
      .busy             (data_busy)
  );
  assign busy = t_valid || c_valid || d_valid || data_busy || up_valid || bs_busy ||
      (walk_busy != '0) || ans_busy;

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
      .look_valid      (d_valid && d_in == IN_TRK),
      .look_entry      (d_req.entry),
      .look_again      (d_out.op == SME_COP_AGAIN),
      .look_took       (first_miss),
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
  // Search table and the bump in flight

  sme_mcache_bankc_search u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .levels      (geom.levels),
      .progress    (progress),
      .search_valid(search_valid),
      .search_pick (search_pick),
      .search_page (search_page),
      .search_level(search_level),
      .sel_search  (sel_search),
      .sel_bump    (sel_bump),
      .sel_bs      (sel_bs),
      .bump_walk   (bump_walk),
      .bump_level  (bump_level),
      .bump_page   (bump_page),
      .d_walk      (d_walk),
      .d_page      (d_page),
      .d_level     (d_level),
      .d_clean     (d_clean),
      .d_walk_mshr (d_walk_mshr),
      .first_miss  (first_miss),
      .first_mshr  (mshr_pick[0]),
      .ws_start    (ws_start),
      .ws_next     (ws_next),
      .ws_wait     (ws_wait),
      .ws_retry    (ws_retry),
      .ws_restart  (ws_restart),
      .bs_next     (bs_next),
      .bs_again    (bs_again),
      .bs_done     (bs_done),
      .alloc       (alloc),
      .evb_alloc   (evb_alloc),
      .anchor_level(anchor_level),
      .walk_free   (walk_free),
      .walk_done   (walk_done),
      .walk_busy   (walk_busy),
      .reserved    (reserved),
      .event_valid (event_valid),
      .bs_probe    (bs_probe),
      .bs_busy     (bs_busy),
      .bs_page     (bs_page),
      .bs_level    (bs_level),
      .bs_claim    (bs_claim),
      .bs_walk     (bs_walk)
  );

  // ---------------------------------------------------------------------------------
  // Tag arrays

  sme_mcache_bankc_tags #(
      .SETS(SETS)
  ) u_tags (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .read_set (set_of(p_line)),
      .t_set    (set_of(t_line)),
      .t_valid  (t_ways.valid),
      .t_dirty  (t_ways.dirty),
      .t_pin    (t_ways.pin),
      .t_rr     (t_ways.rr),
      .t_level  (t_ways.level),
      .t_tag    (t_ways.tag),
      .ins_we   (ins_we),
      .ins_set  (ins_set),
      .ins_way  (ins_way),
      .ins_dirty(ins_dirty_new),
      .ins_pin  (ins_pin_new),
      .ins_tag  (ins_tag),
      .ins_level(ins_level),
      .row_level(d_ways.level),
      .row_tag  (d_ways.tag),
      .set_dirty(set_dirty),
      .dirty_set(dirty_set),
      .dirty_way(dirty_way),
      .undirty  (undirty),
      .pin_we   (pin_we),
      .m_set    (m_set),
      .m_way    (m_way),
      .unpin_we (unpin_we),
      .unpin_set(unpin_set),
      .unpin_way(unpin_way),
      .last_ins (last_ins),
      .last_way (last_way)
  );

endmodule
