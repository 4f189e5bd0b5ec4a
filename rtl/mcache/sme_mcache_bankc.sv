// Bank C of the metadata cache: counter lines and tree nodes. An operation is picked in
// P, compares its chain against the ways, MSHRs and buffers in L, decides in D from the
// registered hits, reads its column in D and modifies and writes it in R, M and W. The
// hits are one clock old at D, so D retries any operation whose lines the previous
// decision moved, and forwards the last three writes into M.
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
    localparam int unsigned REQ_W   = 1 + SME_LINE_W + SME_KEYID_W + ENTRY_W + SME_TAG_W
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

    // Pending table
    input  logic                           pend_pick_valid,
    input  logic          [SME_PEND_W-1:0] pend_pick,
    input  logic          [     REQ_W-1:0] pend_pick_req,
    input  logic                           pend_pick_fail,
    output logic                           pend_pick_take,
    input  logic          [  SME_PEND_W:0] pend_free_count,
    input  logic          [SME_PEND_W-1:0] pend_new_slot,
    output logic                           pend_write,
    output logic          [SME_PEND_W-1:0] pend_write_slot,
    output logic          [     REQ_W-1:0] pend_write_req,
    output sme_wait_e                      pend_write_kind,
    output sme_mshr_idx_t                  pend_write_idx,
    output logic                           pend_write_go,
    output logic                           pend_free,
    output logic          [SME_PEND_W-1:0] pend_free_slot,
    output logic                           pend_own,

    // Walker
    input  logic                                           install_valid,
    output logic                                           install_ready,
    input  sme_mshr_idx_t                                  install_mshr,
    output logic                                           install_ack,
    output logic                                           install_nack,
    input  logic                                           bump_valid,
    output logic                                           bump_ready,
    input  sme_level_t                                     bump_level,
    input  sme_page_t                                      bump_page,
    output logic                                           bump_rsp_valid,
    output sme_bump_e                                      bump_rsp_status,
    output sme_level_t                                     bump_rsp_anchor,
    output sme_version_t                                   bump_rsp_version,
    output logic                                           start_valid,
    output logic          [SME_WALK_W-1:0]                 start_walk,
    output sme_page_t                                      start_page,
    output sme_level_t                                     start_levels,
    output logic          [ SME_CHAIN-1:0][SME_MSHR_W-1:0] start_mshr,
    output sme_anchor_e                                    start_anchor,
    output sme_mshr_idx_t                                  start_anchor_mshr,
    output sme_version_t                                   start_version,
    input  logic          [ SME_WALKS-1:0]                 walk_done,
    output logic          [ SME_WALKS-1:0]                 walk_busy,

    // Lookup into the MSHR file and the write-back buffer
    output sme_line_t                                        look_chain     [SME_CHAIN],
    output sme_line_t                                        decide_chain   [SME_CHAIN],
    input  logic            [ SME_CHAIN-1:0]                 mshr_hit,
    input  sme_mshr_idx_t                                    mshr_hit_idx   [SME_CHAIN],
    input  logic            [ SME_CHAIN-1:0]                 wb_hit,
    input  sme_wb_idx_t                                      wb_hit_idx     [SME_CHAIN],
    input  logic            [ SME_CHAIN-1:0]                 evb_hit,
    input  logic            [ SME_CHAIN-1:0]                 mshr_pick_valid,
    input  logic            [ SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr_pick,
    input  logic                                             mshr_pick_fresh,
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
    input  sme_data_t                                        wb_data        [   SME_WB],

    // MSHR and write-back updates
    output logic                          alloc,
    output logic          [SME_CHAIN-1:0] alloc_level,
    output logic                          dep,
    output sme_mshr_idx_t                 dep_idx,
    output logic                          install,
    output sme_mshr_idx_t                 install_idx,
    output logic                          mshr_bump,
    output sme_mshr_idx_t                 mshr_bump_idx,
    output logic                          wb_bump,
    output sme_wb_idx_t                   wb_bump_idx,
    output logic          [          2:0] bump_slot,
    output logic          [SME_CHAIN-1:0] evb_alloc,
    output logic                          wb_alloc,
    output sme_line_t                     wb_alloc_line,
    output sme_level_t                    wb_alloc_level,
    output sme_page_t                     wb_alloc_page,
    output logic                          wb_fill,
    output sme_wb_idx_t                   wb_fill_idx,
    output sme_data_t                     wb_fill_data,

    // Pins of counter lines waiting for re-encryption
    input logic      pin_enable,
    input logic      unpin_valid,
    input sme_line_t unpin_line,

    output logic              busy,
    output logic [  WAYS-1:0] tag_valid[SETS],
    output logic [TAGF_W-1:0] tag      [SETS][WAYS]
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
    OP_BUMPRSP = 3'd6
  } op_e;

  typedef enum logic [1:0] {
    IN_TRK     = 2'd0,
    IN_FAIL    = 2'd1,
    IN_INSTALL = 2'd2,
    IN_BUMP    = 2'd3
  } in_e;

  // Where a bump's new version is read after D
  typedef enum logic [1:0] {
    SRC_RAM  = 2'd0,
    SRC_MSHR = 2'd1,
    SRC_WB   = 2'd2
  } src_e;

  typedef struct packed {
    op_e                                  op;
    req_t                                 req;
    set_t                                 set;
    way_t                                 way;
    logic [2:0]                           slot;
    logic                                 victim;
    logic                                 was_dirty;
    sme_wb_idx_t                          wb;
    logic [SME_WALK_W-1:0]                walk_slot;
    sme_page_t                            page;
    sme_level_t                           levels;
    logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr;
    sme_anchor_e                          anchor;
    sme_mshr_idx_t                        anchor_mshr;
    sme_bump_e                            bump;
    src_e                                 src;
    sme_version_t                         version;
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

  // Tags
  logic       [WAYS-1:0] dirty       [SETS];
  logic       [WAYS-1:0] pin         [SETS];
  sme_level_t            level       [SETS] [WAYS];
  way_t                  rr          [SETS];

  logic                  turn;

  // ---------------------------------------------------------------------------------
  // P: pick and chain addresses

  logic                  sel_pend;
  logic                  sel_install;
  logic                  sel_bump;
  logic                  sel_trk;

  // Room for this request and the two ahead of it in L and D
  logic                  pend_room;
  assign pend_room = pend_free_count >= (SME_PEND_W + 1)'(3);

  always_comb begin
    sel_pend = 1'b0;
    sel_install = 1'b0;
    sel_bump = 1'b0;
    sel_trk = 1'b0;
    if (enable) begin
      if (pend_pick_valid && (turn || !(install_valid || bump_valid))) begin
        sel_pend = 1'b1;
      end else if (install_valid) begin
        sel_install = 1'b1;
      end else if (bump_valid) begin
        sel_bump = 1'b1;
      end else if (enable_trk && req_valid && pend_room) begin
        sel_trk = 1'b1;
      end
    end
  end

  assign req_ready = enable_trk && !pend_pick_valid && !install_valid && !bump_valid && pend_room;
  assign install_ready = sel_install;
  assign bump_ready = sel_bump;
  assign pend_pick_take = sel_pend;

  req_t      p_req;
  sme_page_t p_page;
  always_comb begin
    p_req = '0;
    if (sel_pend) begin
      p_req = req_t'(pend_pick_req);
    end else begin
      p_req.write = req_inc;
      p_req.line  = req_line;
      p_req.keyid = req_keyid;
      p_req.entry = req_entry;
      // A counter request has no tag, so a roll rides in the tag field
      p_req.tag   = SME_TAG_W'(req_roll);
    end
    p_page = sel_bump ? bump_page : page_of(geom.index_mask, p_req.line);
  end

  // ---------------------------------------------------------------------------------
  // L: compares in the ways here, in the MSHRs and buffers next door

  logic                           l_valid;
  in_e                            l_in;
  req_t                           l_req;
  logic                           l_pend;
  logic          [SME_PEND_W-1:0] l_pend_idx;
  sme_page_t                      l_page;
  sme_level_t                     l_level;
  sme_mshr_idx_t                  l_mshr;
  sme_line_t                      l_chain    [SME_CHAIN];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      l_valid <= 1'b0;
      turn <= 1'b0;
    end else begin
      l_valid <= sel_pend || sel_install || sel_bump || sel_trk;
      turn <= !turn;
    end
  end

  always_ff @(posedge clk) begin
    l_in <= sel_install ? IN_INSTALL : sel_bump ? IN_BUMP :
        (sel_pend && pend_pick_fail) ? IN_FAIL : IN_TRK;
    l_req <= p_req;
    l_pend <= sel_pend;
    l_pend_idx <= pend_pick;
    l_page <= p_page;
    l_level <= bump_level;
    l_mshr <= install_mshr;
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      l_chain[j] <= sme_chain_line(geom, p_page, j);
    end
  end

  assign look_chain = l_chain;

  logic                           d_valid;
  in_e                            d_in;
  req_t                           d_req;
  logic                           d_pend;
  logic          [SME_PEND_W-1:0] d_pend_idx;
  sme_page_t                      d_page;
  sme_level_t                     d_level;
  sme_mshr_idx_t                  d_mshr;
  sme_line_t                      d_ins_line;
  sme_line_t                      d_chain    [SME_CHAIN];
  logic          [ SME_CHAIN-1:0] d_way_hit;
  way_t                           d_way      [SME_CHAIN];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= l_valid;
    end
  end

  always_ff @(posedge clk) begin
    d_in <= l_in;
    d_req <= l_req;
    d_pend <= l_pend;
    d_pend_idx <= l_pend_idx;
    d_page <= l_page;
    d_level <= l_level;
    d_mshr <= l_mshr;
    d_ins_line <= mshr_line[l_mshr];
    d_chain <= l_chain;
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      d_way_hit[j] <= 1'b0;
      d_way[j] <= '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (tag_valid[set_of(
                l_chain[j]
            )][w] && tag[set_of(
                l_chain[j]
            )][w] == tag_of(
                l_chain[j]
            )) begin
          d_way_hit[j] <= 1'b1;
          d_way[j] <= way_t'(w);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // D: decide from the hits of L

  // Lines whose place the previous decision changed, by level (its own lines, and the
  // victim of an install)
  logic      [SME_CHAIN-1:0] moved_valid;
  sme_line_t                 moved_line   [SME_CHAIN];
  logic      [SME_CHAIN-1:0] moved_victim;
  sme_line_t                 victim_line  [SME_CHAIN];

  logic      [SME_CHAIN-1:0] d_on;
  logic                      d_stale;
  always_comb begin
    d_stale = !mshr_pick_fresh && d_in == IN_TRK;
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      d_on[j] = (sme_level_t'(j) <= geom.levels) &&
          (d_way_hit[j] || mshr_hit[j] || wb_hit[j] || evb_hit[j]);
      if (sme_level_t'(j) <= geom.levels) begin
        if (moved_valid[j] && moved_line[j] == d_chain[j]) d_stale = 1'b1;
        if (moved_victim[j] && victim_line[j] == d_chain[j]) d_stale = 1'b1;
        if (mshr_hit[j] && mshr_state[mshr_hit_idx[j]] == SME_MSHR_FREE) d_stale = 1'b1;
      end
    end
  end

  // First on-chip ancestor above the start level, or the on-chip top
  sme_level_t anchor;
  logic       top;
  always_comb begin
    sme_level_t first;
    first  = (d_in == IN_BUMP) ? d_level + 1'b1 : sme_level_t'(1);
    anchor = geom.levels + 1'b1;
    for (int j = SME_CHAIN - 1; j >= 1; j--) begin
      if (sme_level_t'(j) >= first && d_on[j]) begin
        anchor = sme_level_t'(j);
      end
    end
    top = (anchor == geom.levels + 1'b1);
  end

  // Free walk slot
  logic                  walk_free;
  logic [SME_WALK_W-1:0] walk_new;
  always_comb begin
    walk_free = 1'b0;
    walk_new  = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (!walk_busy[w]) begin
        walk_free = 1'b1;
        walk_new  = SME_WALK_W'(w);
      end
    end
  end

  // Victim way of an install, never a pinned one
  set_t ins_set;
  logic ins_found;
  way_t ins_way;
  logic ins_dirty;
  always_comb begin
    ins_set   = set_of(d_ins_line);
    ins_found = 1'b0;
    ins_way   = '0;
    for (int unsigned k = 0; k < WAYS; k++) begin
      way_t w;
      w = rr[ins_set] + way_t'(k);
      if (!ins_found && !pin[ins_set][w]) begin
        ins_found = 1'b1;
        ins_way   = w;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!tag_valid[ins_set][w]) begin
        ins_found = 1'b1;
        ins_way   = way_t'(w);
      end
    end
    ins_dirty = tag_valid[ins_set][ins_way] && dirty[ins_set][ins_way];
  end

  sme_line_t  vic_line;
  sme_level_t vic_level;
  sme_line_t  vic_index;
  assign vic_line  = {tag[ins_set][ins_way], ins_set};
  assign vic_level = level[ins_set][ins_way];
  assign vic_index = vic_line - geom.level_base[vic_level];

  stage_t d_out;
  logic   rd_en;
  addr_t  rd_addr;
  logic   set_dirty;
  set_t   dirty_set;
  way_t   dirty_way;
  logic   ack;
  logic   nack;

  always_comb begin
    sme_level_t a;
    a = anchor;

    d_out = '0;
    d_out.req = d_req;
    d_out.page = d_page;
    d_out.slot = 3'(d_req.line);
    rd_en = 1'b0;
    rd_addr = '0;
    set_dirty = 1'b0;
    dirty_set = '0;
    dirty_way = '0;
    pend_write = 1'b0;
    pend_write_slot = d_pend ? d_pend_idx : pend_new_slot;
    pend_write_kind = SME_WAIT_RETRY;
    pend_write_idx = '0;
    pend_write_go = 1'b0;
    pend_free = 1'b0;
    alloc = 1'b0;
    dep = 1'b0;
    dep_idx = '0;
    install = 1'b0;
    wb_alloc = 1'b0;
    mshr_bump = 1'b0;
    mshr_bump_idx = '0;
    wb_bump = 1'b0;
    wb_bump_idx = '0;
    bump_slot = '0;
    evb_alloc = '0;
    ack = 1'b0;
    nack = 1'b0;

    if (d_valid) begin
      case (d_in)
        IN_FAIL: begin
          d_out.op = OP_FAIL;
        end

        IN_TRK: begin
          if (d_stale) begin
            // Hits from before the last decision, look up again at once
            pend_write = 1'b1;
            pend_write_go = 1'b1;
          end else if (d_way_hit[0]) begin
            d_out.op = OP_RSP;
            d_out.set = set_of(d_chain[0]);
            d_out.way = d_way[0];
            d_out.was_dirty = dirty[set_of(d_chain[0])][d_way[0]];
            rd_en = 1'b1;
            rd_addr = addr_of(set_of(d_chain[0]), d_way[0]);
            set_dirty = d_req.write;
            dirty_set = set_of(d_chain[0]);
            dirty_way = d_way[0];
            pend_free = d_pend;
          end else if (mshr_hit[0] && mshr_state[mshr_hit_idx[0]] == SME_MSHR_FAILED) begin
            d_out.op  = OP_FAIL;
            pend_free = d_pend;
          end else if (mshr_hit[0]) begin
            pend_write = 1'b1;
            pend_write_kind = SME_WAIT_MSHR;
            pend_write_idx = mshr_hit_idx[0];
          end else if (wb_hit[0]) begin
            pend_write = 1'b1;
            pend_write_kind = SME_WAIT_WB;
            pend_write_idx = sme_mshr_idx_t'(wb_hit_idx[0]);
          end else if (!top && wb_hit[a]) begin
            pend_write = 1'b1;
            pend_write_kind = SME_WAIT_WB;
            pend_write_idx = sme_mshr_idx_t'(wb_hit_idx[a]);
          end else if (!top && !d_way_hit[a] && mshr_hit[a] &&
                       mshr_state[mshr_hit_idx[a]] == SME_MSHR_FAILED) begin
            pend_write = 1'b1;
            pend_write_kind = SME_WAIT_MSHR;
            pend_write_idx = mshr_hit_idx[a];
          end else if (!top && !d_way_hit[a] && !mshr_hit[a]) begin
            // Held by the eviction walk
            pend_write = 1'b1;
            pend_write_go = progress;
          end else if (!walk_free || !mshr_pick_valid[a-1] ||
                       (mshr_hit[a] && !d_way_hit[a] && mshr_deps[mshr_hit_idx[a]] == '1)) begin
            pend_write = 1'b1;
            pend_write_go = progress;
          end else begin
            // Walk granted: MSHRs for levels 0 to a-1
            alloc = 1'b1;
            pend_write = 1'b1;
            pend_write_kind = SME_WAIT_MSHR;
            pend_write_idx = mshr_pick[0];
            d_out.op = OP_START;
            d_out.walk_slot = walk_new;
            d_out.levels = a;
            d_out.mshr = mshr_pick;
            if (top) begin
              d_out.anchor = SME_ANCHOR_TOP;
            end else if (d_way_hit[a]) begin
              d_out.anchor = SME_ANCHOR_WAY;
              d_out.set = set_of(d_chain[a]);
              d_out.way = d_way[a];
              d_out.slot = sme_child_slot(d_page, int'(a) - 1);
              rd_en = 1'b1;
              rd_addr = addr_of(set_of(d_chain[a]), d_way[a]);
            end else begin
              d_out.anchor = SME_ANCHOR_MSHR;
              d_out.anchor_mshr = mshr_hit_idx[a];
              dep = 1'b1;
              dep_idx = mshr_hit_idx[a];
            end
          end
        end

        IN_INSTALL: begin
          if (mshr_state[d_mshr] == SME_MSHR_VERIFIED && mshr_deps[d_mshr] == '0 && ins_found &&
              (!ins_dirty || wb_room)) begin
            ack = 1'b1;
            install = 1'b1;
            wb_alloc = ins_dirty;
            d_out.op = OP_INSTALL;
            d_out.set = ins_set;
            d_out.way = ins_way;
            d_out.victim = ins_dirty;
            d_out.wb = wb_new;
            rd_en = 1'b1;
            rd_addr = addr_of(ins_set, ins_way);
          end else begin
            nack = 1'b1;
          end
        end

        IN_BUMP: begin
          d_out.op = OP_BUMPRSP;
          d_out.levels = a;
          bump_slot = sme_child_slot(d_page, int'(a) - 1);
          d_out.slot = bump_slot;
          if (d_stale) begin
            d_out.bump = SME_BUMP_WAIT;
          end else if (top) begin
            d_out.bump = SME_BUMP_TOP;
            for (int unsigned j = 1; j < SME_CHAIN; j++) begin
              evb_alloc[j] = sme_level_t'(j) > d_level && sme_level_t'(j) < a;
            end
          end else if (d_way_hit[a]) begin
            d_out.op = OP_BUMP;
            d_out.bump = SME_BUMP_OK;
            d_out.set = set_of(d_chain[a]);
            d_out.way = d_way[a];
            rd_en = 1'b1;
            rd_addr = addr_of(set_of(d_chain[a]), d_way[a]);
            set_dirty = 1'b1;
            dirty_set = set_of(d_chain[a]);
            dirty_way = d_way[a];
            for (int unsigned j = 1; j < SME_CHAIN; j++) begin
              evb_alloc[j] = sme_level_t'(j) > d_level && sme_level_t'(j) < a;
            end
          end else if (mshr_hit[a] && mshr_state[mshr_hit_idx[a]] == SME_MSHR_VERIFIED) begin
            d_out.bump = SME_BUMP_OK;
            d_out.src = SRC_MSHR;
            d_out.anchor_mshr = mshr_hit_idx[a];
            mshr_bump = 1'b1;
            mshr_bump_idx = mshr_hit_idx[a];
            for (int unsigned j = 1; j < SME_CHAIN; j++) begin
              evb_alloc[j] = sme_level_t'(j) > d_level && sme_level_t'(j) < a;
            end
          end else if (wb_hit[a] && wb_state[wb_hit_idx[a]] == SME_WB_NEEDWALK &&
                       wb_ok[wb_hit_idx[a]]) begin
            d_out.bump = SME_BUMP_OK;
            d_out.src = SRC_WB;
            d_out.wb = wb_hit_idx[a];
            wb_bump = 1'b1;
            wb_bump_idx = wb_hit_idx[a];
            for (int unsigned j = 1; j < SME_CHAIN; j++) begin
              evb_alloc[j] = sme_level_t'(j) > d_level && sme_level_t'(j) < a;
            end
          end else begin
            d_out.bump = SME_BUMP_WAIT;
          end
        end

        default: ;
      endcase
    end
  end

  assign install_ack = ack;
  assign install_nack = nack;
  assign install_idx = d_mshr;
  assign pend_write_req = REQ_W'(d_req);
  assign pend_free_slot = d_pend_idx;
  assign pend_own = d_pend;
  assign decide_chain = d_chain;

  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      alloc_level[j] = alloc && sme_level_t'(j) < anchor;
    end
  end

  assign wb_alloc_line  = vic_line;
  assign wb_alloc_level = vic_level;
  assign wb_alloc_page  = SME_PAGE_W'(vic_index << (3 * vic_level));

  // Moved lines for the next decision
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      moved_valid  <= '0;
      moved_victim <= '0;
    end else begin
      moved_valid  <= '0;
      moved_victim <= '0;
      for (int unsigned j = 0; j < SME_CHAIN; j++) begin
        if (alloc_level[j] || evb_alloc[j]) moved_valid[j] <= 1'b1;
      end
      if (install) begin
        moved_valid[mshr_level[d_mshr]] <= 1'b1;
        moved_victim[vic_level] <= tag_valid[ins_set][ins_way];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      moved_line[j]  <= d_chain[j];
      victim_line[j] <= vic_line;
    end
    if (install) moved_line[mshr_level[d_mshr]] <= d_ins_line;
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
  // The version source is spent in R
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t    m_stage;
  /* verilator lint_on UNUSEDSIGNAL */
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

  // A bump in an MSHR or write-back entry lands at the end of D, so R reads the bumped
  // version there
  sme_version_t r_version;
  always_comb begin
    case (r_stage.src)
      SRC_MSHR: r_version = sme_node_version(mshr_data[r_stage.anchor_mshr], r_stage.slot);
      SRC_WB:   r_version = sme_node_version(wb_data[r_stage.wb], r_stage.slot);
      default:  r_version = r_stage.version;
    endcase
  end

  always_ff @(posedge clk) begin
    r_stage <= d_out;
    r_install <= mshr_data[d_mshr];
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
  sme_data_t m_line;
  always_comb begin
    m_line = m_ram;
    if (h2_valid && h2_set == m_stage.set && h2_way == m_stage.way) m_line = h2_data;
    if (h1_valid && h1_set == m_stage.set && h1_way == m_stage.way) m_line = h1_data;
    if (w_valid && w_set == m_stage.set && w_way == m_stage.way) m_line = w_data;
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
          m_new[SME_CTR_MAJOR_LSB+:SME_MAJOR_W] = m_major + 1'b1;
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
        m_new   = sme_node_bump(m_line, m_stage.slot);
      end
      default: ;
    endcase
  end

  // An overflow changes nothing, so it takes back the dirty bit that its lookup set,
  // unless the line was dirty before or a younger write or install in R has set it again
  logic undirty;
  always_comb begin
    undirty = m_stage.op == OP_RSP && m_overflow && !m_stage.was_dirty;
    if (r_stage.set == m_stage.set && r_stage.way == m_stage.way &&
        ((r_stage.op == OP_RSP && r_stage.req.write) || r_stage.op == OP_INSTALL ||
         r_stage.op == OP_BUMP)) begin
      undirty = 1'b0;
    end
  end

  // Counter responses
  assign rsp_valid = (m_stage.op == OP_RSP) || (m_stage.op == OP_FAIL);
  assign rsp_entry = m_stage.req.entry;
  assign rsp_major = m_major;
  assign rsp_minor = m_stage.req.write && !m_overflow && !m_roll ? m_minor + 1'b1 : m_minor;
  assign rsp_overflow = (m_stage.op == OP_RSP) && m_overflow;
  assign rsp_fail = (m_stage.op == OP_FAIL);
  assign rsp_line = m_line;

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
  assign bump_rsp_status = m_stage.bump;
  assign bump_rsp_anchor = m_stage.levels;
  assign bump_rsp_version = (m_stage.op == OP_BUMP) ? sme_node_version(
      m_line, m_stage.slot
  ) + 1'b1 : m_stage.version;

  // Victim copy to its write-back entry
  assign wb_fill = (m_stage.op == OP_INSTALL) && m_stage.victim;
  assign wb_fill_idx = m_stage.wb;
  assign wb_fill_data = m_line;

  assign busy = l_valid || d_valid || (r_stage.op != OP_NONE) || (m_stage.op != OP_NONE) || w_valid;

  // ---------------------------------------------------------------------------------
  // Tags and walk slots

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        tag_valid[s] <= '0;
        dirty[s] <= '0;
        pin[s] <= '0;
        rr[s] <= '0;
      end
      walk_busy <= '0;
    end else begin
      if (undirty) dirty[m_stage.set][m_stage.way] <= 1'b0;
      if (set_dirty) dirty[dirty_set][dirty_way] <= 1'b1;
      if (install) begin
        tag_valid[ins_set][ins_way] <= 1'b1;
        dirty[ins_set][ins_way] <= mshr_dirty[d_mshr];
        pin[ins_set][ins_way] <= 1'b0;
        rr[ins_set] <= ins_way + 1'b1;
      end
      if (pin_enable && m_stage.op == OP_RSP && m_overflow) pin[m_stage.set][m_stage.way] <= 1'b1;
      if (unpin_valid) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (tag[set_of(unpin_line)][w] == tag_of(unpin_line)) pin[set_of(unpin_line)][w] <= 1'b0;
        end
      end

      if (alloc) walk_busy[walk_new] <= 1'b1;
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        if (walk_done[w]) walk_busy[w] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (install) begin
      tag[ins_set][ins_way]   <= tag_of(d_ins_line);
      level[ins_set][ins_way] <= mshr_level[d_mshr];
    end
  end

endmodule
