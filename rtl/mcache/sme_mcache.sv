// Metadata cache. Bank C holds counter lines and tree nodes, bank M holds MAC lines,
// each 8-way with half of the capacity and one access per clock. A counter lookup
// compares its line and every ancestor against the ways, MSHRs, write-back buffer and
// eviction buffers in flops, and a miss is granted a walk with MSHRs for its whole
// missing chain at once. Counter updates read, modify and write a line over four
// stages, taking the line from the youngest of the last three writes.
module sme_mcache
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned META_KB = SME_META_KB_MAX
) (
    input logic clk,
    input logic rst_n,

    sme_cfg_if.dst     cfg,
    sme_run_if.dst     run,
    sme_meta_if.cache  meta,
    sme_inval_if.cache inval,
    sme_dram_if.client dram,
    sme_walk_if.cache  walk,

    // Pins of counter lines waiting for re-encryption
    input logic      pin_enable,
    input logic      unpin_valid,
    input sme_line_t unpin_line
);

  localparam int unsigned ENTRY_W = meta.ENTRY_W;
  localparam int unsigned SETS = META_KB;
  localparam int unsigned SET_W = $clog2(SETS);
  localparam int unsigned WAYS = SME_META_WAYS;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned TAGF_W = SME_LINE_W - SET_W;
  localparam int unsigned DEPTH = SETS * WAYS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);
  localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1);
  localparam int unsigned DEPS_W = 4;

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAGF_W-1:0] tagf_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef enum logic [1:0] {
    WAIT_MSHR  = 2'd0,
    WAIT_WB    = 2'd1,
    WAIT_RETRY = 2'd2
  } wait_e;

  typedef struct packed {
    logic               write;
    sme_line_t          line;
    sme_keyid_t         keyid;
    logic [ENTRY_W-1:0] entry;
    sme_tag_t           tag;
  } req_t;

  // Bank C operations
  typedef enum logic [2:0] {
    COP_NONE    = 3'd0,
    COP_RSP     = 3'd1,
    COP_FAIL    = 3'd2,
    COP_START   = 3'd3,
    COP_INSTALL = 3'd4,
    COP_BUMP    = 3'd5,
    COP_BUMPRSP = 3'd6
  } cop_e;

  typedef enum logic [1:0] {
    CIN_TRK     = 2'd0,
    CIN_FAIL    = 2'd1,
    CIN_INSTALL = 2'd2,
    CIN_BUMP    = 2'd3
  } cin_e;

  // Bank M operations
  typedef enum logic [1:0] {
    MIN_REQ     = 2'd0,
    MIN_FAIL    = 2'd1,
    MIN_INSTALL = 2'd2
  } min_e;

  typedef struct packed {
    cop_e                                 op;
    req_t                                 req;
    set_t                                 set;
    way_t                                 way;
    logic [2:0]                           slot;
    logic                                 victim;
    sme_wb_idx_t                          wb;
    logic [SME_WALK_W-1:0]                walk_slot;
    sme_page_t                            page;
    sme_level_t                           levels;
    logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr;
    sme_anchor_e                          anchor;
    sme_mshr_idx_t                        anchor_mshr;
    sme_bump_e                            bump;
    sme_version_t                         version;
  } cstage_t;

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

  // Geometry
  sme_geom_t geom;
  always_ff @(posedge clk) begin
    geom <= sme_geom_of(cfg.cfg);
  end

  logic enable;
  logic inval_clear;
  logic enable_trk;
  assign enable = run.run;
  assign enable_trk = run.run && !inval.req;

  // ---------------------------------------------------------------------------------
  // State

  // Bank C tags
  logic            [     WAYS-1:0] c_valid       [     SETS];
  logic            [     WAYS-1:0] c_dirty       [     SETS];
  logic            [     WAYS-1:0] c_pin         [     SETS];
  tagf_t                           c_tag         [     SETS] [WAYS];
  sme_level_t                      c_level       [     SETS] [WAYS];
  way_t                            c_rr          [     SETS];

  // Bank M tags, a way is valid while any slot is
  logic            [          7:0] b_mask        [     SETS] [WAYS];
  logic            [     WAYS-1:0] b_dirty       [     SETS];
  tagf_t                           b_tag         [     SETS] [WAYS];
  way_t                            b_rr          [     SETS];

  // MSHRs
  sme_mshr_state_e                 m_state       [SME_MSHRS];
  sme_line_t                       m_line        [SME_MSHRS];
  logic            [SME_MSHRS-1:0] m_mac;
  sme_level_t                      m_level       [SME_MSHRS];
  sme_data_t                       m_data        [SME_MSHRS];
  logic            [          7:0] m_mask        [SME_MSHRS];
  logic            [SME_MSHRS-1:0] m_dirty;
  logic            [SME_MSHRS-1:0] m_poison;
  logic            [   DEPS_W-1:0] m_deps        [SME_MSHRS];

  // Write-back buffer, entries 0 to 3 for bank C and 4 to 7 for bank M
  sme_wb_state_e                   w_state       [   SME_WB];
  sme_line_t                       w_line        [   SME_WB];
  sme_level_t                      w_level       [   SME_WB];
  sme_page_t                       w_page        [   SME_WB];
  sme_data_t                       w_data        [   SME_WB];
  logic            [          7:0] w_mask        [   SME_WB];
  logic            [   SME_WB-1:0] w_ok;

  // Eviction buffers, one per level
  logic            [SME_CHAIN-1:0] e_valid;
  sme_line_t                       e_line        [SME_CHAIN];

  // Pending requests of each bank
  logic            [ SME_PEND-1:0] pc_valid;
  logic            [ SME_PEND-1:0] pc_busy;
  logic            [ SME_PEND-1:0] pc_go;
  logic            [ SME_PEND-1:0] pc_fail;
  req_t                            pc_req        [ SME_PEND];
  wait_e                           pc_wait       [ SME_PEND];
  sme_mshr_idx_t                   pc_idx        [ SME_PEND];

  logic            [ SME_PEND-1:0] pm_valid;
  logic            [ SME_PEND-1:0] pm_busy;
  logic            [ SME_PEND-1:0] pm_go;
  logic            [ SME_PEND-1:0] pm_fail;
  req_t                            pm_req        [ SME_PEND];
  wait_e                           pm_wait       [ SME_PEND];
  sme_mshr_idx_t                   pm_idx        [ SME_PEND];

  logic            [SME_WALKS-1:0] walk_busy;
  logic                            progress;
  logic                            c_turn;

  // ---------------------------------------------------------------------------------
  // Status vectors

  logic            [SME_MSHRS-1:0] m_free;
  logic            [    CNT_W-1:0] m_free_count;
  logic            [ SME_PEND-1:0] pc_ready;
  logic            [ SME_PEND-1:0] pm_ready;
  logic            [ SME_PEND_W:0] pc_free_count;
  logic            [ SME_PEND_W:0] pm_free_count;

  always_comb begin
    m_free_count = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      m_free[x] = (m_state[x] == SME_MSHR_FREE);
      m_free_count = m_free_count + CNT_W'(m_free[x]);
    end
    pc_free_count = '0;
    pm_free_count = '0;
    for (int unsigned p = 0; p < SME_PEND; p++) begin
      pc_ready[p]   = pc_valid[p] && !pc_busy[p] && (pc_go[p] || pc_fail[p]);
      pm_ready[p]   = pm_valid[p] && !pm_busy[p] && (pm_go[p] || pm_fail[p]);
      pc_free_count = pc_free_count + (SME_PEND_W + 1)'(!pc_valid[p]);
      pm_free_count = pm_free_count + (SME_PEND_W + 1)'(!pm_valid[p]);
    end
  end

  for (genvar x = 0; x < SME_MSHRS; x++) begin : g_status
    assign walk.mshr_arrived[x]  = (m_state[x] == SME_MSHR_ARRIVED) ||
        (m_state[x] == SME_MSHR_VERIFIED) || (m_state[x] == SME_MSHR_FAILED);
    assign walk.mshr_poison[x] = m_poison[x];
    assign walk.mshr_verified[x] = (m_state[x] == SME_MSHR_VERIFIED);
    assign walk.mshr_failed[x] = (m_state[x] == SME_MSHR_FAILED);
  end

  assign walk.rd0_data   = m_data[walk.rd0_idx];
  assign walk.rd1_data   = m_data[walk.rd1_idx];
  assign walk.wb_rd_data = w_data[walk.wb_rd_idx];

  // ---------------------------------------------------------------------------------
  // Bank C, P stage: arbitration and chain addresses

  logic pc_pick_valid;
  logic [SME_PEND_W-1:0] pc_pick;
  always_comb begin
    pc_pick_valid = 1'b0;
    pc_pick = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (pc_ready[p]) begin
        pc_pick_valid = 1'b1;
        pc_pick = SME_PEND_W'(p);
      end
    end
  end

  logic sel_c_pend;
  logic sel_c_install;
  logic sel_c_bump;
  logic sel_c_trk;

  always_comb begin
    sel_c_pend = 1'b0;
    sel_c_install = 1'b0;
    sel_c_bump = 1'b0;
    sel_c_trk = 1'b0;
    if (enable) begin
      if (pc_pick_valid && (c_turn || !(walk.install_valid || walk.bump_valid))) begin
        sel_c_pend = 1'b1;
      end else if (walk.install_valid) begin
        sel_c_install = 1'b1;
      end else if (walk.bump_valid) begin
        sel_c_bump = 1'b1;
      end else if (enable_trk && meta.ctr_req_valid && pc_free_count >= 2) begin
        sel_c_trk = 1'b1;
      end
    end
  end

  assign meta.ctr_req_ready = enable_trk && !pc_pick_valid && !walk.install_valid &&
      !walk.bump_valid && pc_free_count >= 2;
  assign walk.install_ready = sel_c_install;
  assign walk.bump_ready = sel_c_bump;

  req_t      c_p_req;
  sme_page_t c_p_page;
  always_comb begin
    c_p_req = '0;
    if (sel_c_pend) begin
      c_p_req = pc_req[pc_pick];
    end else begin
      c_p_req.write = meta.ctr_req_inc;
      c_p_req.line  = meta.ctr_req_line;
      c_p_req.keyid = meta.ctr_req_keyid;
      c_p_req.entry = meta.ctr_req_entry;
    end
    c_p_page = sel_c_bump ? walk.bump_page : page_of(geom.index_mask, c_p_req.line);
  end

  // L stage registers
  logic                           c_l_valid;
  cin_e                           c_l_in;
  req_t                           c_l_req;
  logic                           c_l_pend;
  logic          [SME_PEND_W-1:0] c_l_pend_idx;
  sme_page_t                      c_l_page;
  sme_level_t                     c_l_level;
  sme_mshr_idx_t                  c_l_mshr;
  sme_line_t                      c_l_chain    [SME_CHAIN];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_l_valid <= 1'b0;
      c_turn <= 1'b0;
    end else begin
      c_l_valid <= sel_c_pend || sel_c_install || sel_c_bump || sel_c_trk;
      c_turn <= !c_turn;
    end
  end

  always_ff @(posedge clk) begin
    c_l_in <= sel_c_install ? CIN_INSTALL : sel_c_bump ? CIN_BUMP :
        (sel_c_pend && pc_fail[pc_pick]) ? CIN_FAIL : CIN_TRK;
    c_l_req <= c_p_req;
    c_l_pend <= sel_c_pend;
    c_l_pend_idx <= pc_pick;
    c_l_page <= c_p_page;
    c_l_level <= walk.bump_level;
    c_l_mshr <= walk.install_mshr;
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      c_l_chain[j] <= sme_chain_line(geom, c_p_page, j);
    end
  end

  // ---------------------------------------------------------------------------------
  // Bank C, L stage: lookup of the chain in ways, MSHRs, write-back and eviction buffers

  logic          [SME_CHAIN-1:0] lk_on;
  logic          [SME_CHAIN-1:0] lk_way_hit;
  way_t                          lk_way      [SME_CHAIN];
  logic          [SME_CHAIN-1:0] lk_mshr_hit;
  sme_mshr_idx_t                 lk_mshr     [SME_CHAIN];
  logic          [SME_CHAIN-1:0] lk_wb_hit;
  sme_wb_idx_t                   lk_wb       [SME_CHAIN];
  logic          [SME_CHAIN-1:0] lk_evb_hit;

  always_comb begin
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      set_t set_j;
      set_j = set_of(c_l_chain[j]);
      lk_way_hit[j] = 1'b0;
      lk_way[j] = '0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        if (c_valid[set_j][w] && c_tag[set_j][w] == tag_of(c_l_chain[j])) begin
          lk_way_hit[j] = 1'b1;
          lk_way[j] = way_t'(w);
        end
      end
      lk_mshr_hit[j] = 1'b0;
      lk_mshr[j] = '0;
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (!m_free[x] && !m_mac[x] && m_line[x] == c_l_chain[j]) begin
          lk_mshr_hit[j] = 1'b1;
          lk_mshr[j] = sme_mshr_idx_t'(x);
        end
      end
      lk_wb_hit[j] = 1'b0;
      lk_wb[j] = '0;
      for (int unsigned e = 0; e < SME_WB_BANK; e++) begin
        if (w_state[e] != SME_WB_FREE && w_line[e] == c_l_chain[j]) begin
          lk_wb_hit[j] = 1'b1;
          lk_wb[j] = sme_wb_idx_t'(e);
        end
      end
      lk_evb_hit[j] = e_valid[j] && e_line[j] == c_l_chain[j];
      lk_on[j] = (sme_level_t'(j) <= geom.levels) &&
          (lk_way_hit[j] || lk_mshr_hit[j] || lk_wb_hit[j] || lk_evb_hit[j]);
    end
  end

  // First on-chip ancestor above the start level, or the on-chip top
  sme_level_t lk_anchor;
  logic       lk_top;
  always_comb begin
    sme_level_t first;
    first = (c_l_in == CIN_BUMP) ? c_l_level + 1'b1 : sme_level_t'(1);
    lk_anchor = geom.levels + 1'b1;
    for (int j = SME_CHAIN - 1; j >= 1; j--) begin
      if (sme_level_t'(j) >= first && lk_on[j]) begin
        lk_anchor = sme_level_t'(j);
      end
    end
    lk_top = (lk_anchor == geom.levels + 1'b1);
  end

  // Free MSHRs for a chain, lowest first
  logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] lk_pick;
  always_comb begin
    int unsigned taken;
    taken   = 0;
    lk_pick = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (m_free[x] && taken < SME_CHAIN) begin
        lk_pick[taken] = SME_MSHR_W'(x);
        taken = taken + 1;
      end
    end
  end

  // Free walk slot, free pending entry, free bank C write-back entry
  logic                         lk_walk_free;
  logic        [SME_WALK_W-1:0] lk_walk;
  logic        [SME_PEND_W-1:0] lk_pc_new;
  logic                         lk_wb_free;
  sme_wb_idx_t                  lk_wb_new;
  always_comb begin
    lk_walk_free = 1'b0;
    lk_walk = '0;
    for (int w = SME_WALKS - 1; w >= 0; w--) begin
      if (!walk_busy[w]) begin
        lk_walk_free = 1'b1;
        lk_walk = SME_WALK_W'(w);
      end
    end
    lk_pc_new = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (!pc_valid[p]) lk_pc_new = SME_PEND_W'(p);
    end
    lk_wb_free = 1'b0;
    lk_wb_new  = '0;
    for (int e = SME_WB_BANK - 1; e >= 0; e--) begin
      if (w_state[e] == SME_WB_FREE) begin
        lk_wb_free = 1'b1;
        lk_wb_new  = sme_wb_idx_t'(e);
      end
    end
  end

  // Victim way of an install, never a pinned one
  sme_line_t ins_line;
  set_t      ins_set;
  logic      ins_found;
  way_t      ins_way;
  logic      ins_dirty;
  always_comb begin
    ins_line  = m_line[c_l_mshr];
    ins_set   = set_of(ins_line);
    ins_found = 1'b0;
    ins_way   = '0;
    for (int unsigned k = 0; k < WAYS; k++) begin
      way_t w;
      w = c_rr[ins_set] + way_t'(k);
      if (!ins_found && !c_pin[ins_set][w]) begin
        ins_found = 1'b1;
        ins_way   = w;
      end
    end
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!c_valid[ins_set][w]) begin
        ins_found = 1'b1;
        ins_way   = way_t'(w);
      end
    end
    ins_dirty = c_valid[ins_set][ins_way] && c_dirty[ins_set][ins_way];
  end

  // Decisions
  cstage_t                        c_l_out;
  logic                           c_rd_en;
  addr_t                          c_rd_addr;
  logic                           c_set_dirty;
  set_t                           c_dirty_set;
  way_t                           c_dirty_way;
  logic                           c_pend_write;
  logic          [SME_PEND_W-1:0] c_pend_slot;
  wait_e                          c_pend_kind;
  sme_mshr_idx_t                  c_pend_idx;
  logic                           c_pend_free;
  logic                           c_alloc;
  logic                           c_dep;
  sme_mshr_idx_t                  c_dep_idx;
  logic                           c_install;
  logic                           c_wb_alloc;
  logic                           c_mshr_bump;
  sme_mshr_idx_t                  c_mshr_bump_idx;
  logic                           c_wb_bump;
  sme_wb_idx_t                    c_wb_bump_idx;
  logic          [           2:0] c_bump_slot;
  logic                           c_evb_alloc;
  logic                           c_ack;
  logic                           c_nack;

  always_comb begin
    sme_level_t a;
    logic       leaf_way;
    logic       leaf_mshr;
    logic       leaf_wb;

    c_l_out = '0;
    c_l_out.req = c_l_req;
    c_l_out.page = c_l_page;
    c_l_out.slot = 3'(c_l_req.line);
    c_rd_en = 1'b0;
    c_rd_addr = '0;
    c_set_dirty = 1'b0;
    c_dirty_set = '0;
    c_dirty_way = '0;
    c_pend_write = 1'b0;
    c_pend_slot = c_l_pend ? c_l_pend_idx : lk_pc_new;
    c_pend_kind = WAIT_RETRY;
    c_pend_idx = '0;
    c_pend_free = 1'b0;
    c_alloc = 1'b0;
    c_dep = 1'b0;
    c_dep_idx = '0;
    c_install = 1'b0;
    c_wb_alloc = 1'b0;
    c_mshr_bump = 1'b0;
    c_mshr_bump_idx = '0;
    c_wb_bump = 1'b0;
    c_wb_bump_idx = '0;
    c_bump_slot = '0;
    c_evb_alloc = 1'b0;
    c_ack = 1'b0;
    c_nack = 1'b0;
    a = lk_anchor;
    leaf_way = lk_way_hit[0];
    leaf_mshr = lk_mshr_hit[0];
    leaf_wb = lk_wb_hit[0];

    if (c_l_valid) begin
      case (c_l_in)
        CIN_FAIL: begin
          c_l_out.op = COP_FAIL;
        end

        CIN_TRK: begin
          if (leaf_way) begin
            c_l_out.op = COP_RSP;
            c_l_out.set = set_of(c_l_chain[0]);
            c_l_out.way = lk_way[0];
            c_rd_en = 1'b1;
            c_rd_addr = addr_of(set_of(c_l_chain[0]), lk_way[0]);
            c_set_dirty = c_l_req.write;
            c_dirty_set = set_of(c_l_chain[0]);
            c_dirty_way = lk_way[0];
            c_pend_free = c_l_pend;
          end else if (leaf_mshr && m_state[lk_mshr[0]] == SME_MSHR_FAILED) begin
            c_l_out.op  = COP_FAIL;
            c_pend_free = c_l_pend;
          end else if (leaf_mshr) begin
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_MSHR;
            c_pend_idx   = lk_mshr[0];
          end else if (leaf_wb) begin
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_WB;
            c_pend_idx   = sme_mshr_idx_t'(lk_wb[0]);
          end else if (!lk_top && lk_wb_hit[a]) begin
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_WB;
            c_pend_idx   = sme_mshr_idx_t'(lk_wb[a]);
          end else if (!lk_top && !lk_way_hit[a] && lk_mshr_hit[a] &&
                       m_state[lk_mshr[a]] == SME_MSHR_FAILED) begin
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_MSHR;
            c_pend_idx   = lk_mshr[a];
          end else if (!lk_top && !lk_way_hit[a] && !lk_mshr_hit[a]) begin
            // Held by the eviction walk
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_RETRY;
          end else if (!lk_walk_free || m_free_count < CNT_W'(a) ||
                       (lk_mshr_hit[a] && !lk_way_hit[a] && m_deps[lk_mshr[a]] == '1)) begin
            c_pend_write = 1'b1;
            c_pend_kind  = WAIT_RETRY;
          end else begin
            // Walk granted: MSHRs for levels 0 to a-1
            c_alloc = 1'b1;
            c_pend_write = 1'b1;
            c_pend_kind = WAIT_MSHR;
            c_pend_idx = lk_pick[0];
            c_l_out.op = COP_START;
            c_l_out.walk_slot = lk_walk;
            c_l_out.levels = a;
            c_l_out.mshr = lk_pick;
            if (lk_top) begin
              c_l_out.anchor = SME_ANCHOR_TOP;
            end else if (lk_way_hit[a]) begin
              c_l_out.anchor = SME_ANCHOR_WAY;
              c_l_out.set = set_of(c_l_chain[a]);
              c_l_out.way = lk_way[a];
              c_l_out.slot = sme_child_slot(c_l_page, int'(a) - 1);
              c_rd_en = 1'b1;
              c_rd_addr = addr_of(set_of(c_l_chain[a]), lk_way[a]);
            end else begin
              c_l_out.anchor = SME_ANCHOR_MSHR;
              c_l_out.anchor_mshr = lk_mshr[a];
              c_dep = 1'b1;
              c_dep_idx = lk_mshr[a];
            end
          end
        end

        CIN_INSTALL: begin
          if (m_state[c_l_mshr] == SME_MSHR_VERIFIED && m_deps[c_l_mshr] == '0 && ins_found &&
              (!ins_dirty || lk_wb_free)) begin
            c_ack = 1'b1;
            c_install = 1'b1;
            c_wb_alloc = ins_dirty;
            c_l_out.op = COP_INSTALL;
            c_l_out.set = ins_set;
            c_l_out.way = ins_way;
            c_l_out.victim = ins_dirty;
            c_l_out.wb = lk_wb_new;
            c_rd_en = 1'b1;
            c_rd_addr = addr_of(ins_set, ins_way);
          end else begin
            c_nack = 1'b1;
          end
        end

        CIN_BUMP: begin
          c_l_out.op = COP_BUMPRSP;
          c_l_out.levels = a;
          c_bump_slot = sme_child_slot(c_l_page, int'(a) - 1);
          c_l_out.slot = c_bump_slot;
          if (lk_top) begin
            c_l_out.bump = SME_BUMP_TOP;
            c_evb_alloc  = 1'b1;
          end else if (lk_way_hit[a]) begin
            c_l_out.op = COP_BUMP;
            c_l_out.bump = SME_BUMP_OK;
            c_l_out.set = set_of(c_l_chain[a]);
            c_l_out.way = lk_way[a];
            c_rd_en = 1'b1;
            c_rd_addr = addr_of(set_of(c_l_chain[a]), lk_way[a]);
            c_set_dirty = 1'b1;
            c_dirty_set = set_of(c_l_chain[a]);
            c_dirty_way = lk_way[a];
            c_evb_alloc = 1'b1;
          end else if (lk_mshr_hit[a] && m_state[lk_mshr[a]] == SME_MSHR_VERIFIED) begin
            c_l_out.bump = SME_BUMP_OK;
            c_l_out.version = sme_node_version(m_data[lk_mshr[a]], c_bump_slot) + 1'b1;
            c_mshr_bump = 1'b1;
            c_mshr_bump_idx = lk_mshr[a];
            c_evb_alloc = 1'b1;
          end else if (lk_wb_hit[a] && w_state[lk_wb[a]] == SME_WB_NEEDWALK && w_ok[lk_wb[a]]) begin
            c_l_out.bump = SME_BUMP_OK;
            c_l_out.version = sme_node_version(w_data[lk_wb[a]], c_bump_slot) + 1'b1;
            c_wb_bump = 1'b1;
            c_wb_bump_idx = lk_wb[a];
            c_evb_alloc = 1'b1;
          end else begin
            c_l_out.bump = SME_BUMP_WAIT;
          end
        end

        default: ;
      endcase
    end
  end

  assign walk.install_ack  = c_ack;
  assign walk.install_nack = c_nack;

  // Bank C data array
  sme_data_t c_rd_data;
  logic      c_wr_en;
  addr_t     c_wr_addr;
  sme_data_t c_wr_data;

  sme_mcache_lines #(
      .DEPTH(DEPTH)
  ) u_lines_c (
      .clk    (clk),
      .rd_en  (c_rd_en),
      .rd_addr(c_rd_addr),
      .rd_data(c_rd_data),
      .wr_en  ({SME_COLS{c_wr_en}}),
      .wr_addr(c_wr_addr),
      .wr_data(c_wr_data)
  );

  // ---------------------------------------------------------------------------------
  // Bank C, R, M and W stages

  logic      c_m_write;
  sme_data_t c_m_new;

  cstage_t   c_r;
  cstage_t   c_m;
  sme_data_t c_r_install;
  sme_data_t c_m_install;
  sme_data_t c_m_ram;

  logic      c_w_valid;
  set_t      c_w_set;
  way_t      c_w_way;
  sme_data_t c_w_data;
  logic      c_h1_valid;
  set_t      c_h1_set;
  way_t      c_h1_way;
  sme_data_t c_h1_data;
  logic      c_h2_valid;
  set_t      c_h2_set;
  way_t      c_h2_way;
  sme_data_t c_h2_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c_w_valid  <= 1'b0;
      c_h1_valid <= 1'b0;
      c_h2_valid <= 1'b0;
    end else begin
      c_w_valid  <= c_m_write;
      c_h1_valid <= c_w_valid;
      c_h2_valid <= c_h1_valid;
    end
  end

  always_ff @(posedge clk) begin
    c_r <= c_l_out;
    c_r_install <= m_data[c_l_mshr];
    c_m <= c_r;
    c_m_install <= c_r_install;
    c_m_ram <= c_rd_data;
    c_w_set <= c_m.set;
    c_w_way <= c_m.way;
    c_w_data <= c_m_new;
    c_h1_set <= c_w_set;
    c_h1_way <= c_w_way;
    c_h1_data <= c_w_data;
    c_h2_set <= c_h1_set;
    c_h2_way <= c_h1_way;
    c_h2_data <= c_h1_data;
    if (!rst_n) begin
      c_r.op <= COP_NONE;
      c_m.op <= COP_NONE;
    end
  end

  assign c_wr_en   = c_w_valid;
  assign c_wr_addr = addr_of(c_w_set, c_w_way);
  assign c_wr_data = c_w_data;

  // The RAM misses the writes of the three clocks since the read, so the line comes
  // from the youngest of them
  sme_data_t c_m_line;
  always_comb begin
    c_m_line = c_m_ram;
    if (c_h2_valid && c_h2_set == c_m.set && c_h2_way == c_m.way) c_m_line = c_h2_data;
    if (c_h1_valid && c_h1_set == c_m.set && c_h1_way == c_m.way) c_m_line = c_h1_data;
    if (c_w_valid && c_w_set == c_m.set && c_w_way == c_m.way) c_m_line = c_w_data;
  end

  // Modify
  logic [        SME_MINOR_W-1:0] c_m_minor;
  logic [        SME_MAJOR_W-1:0] c_m_major;
  logic                           c_m_overflow;
  logic [SME_PAGE_LINES_LOG2-1:0] c_m_line_idx;

  always_comb begin
    c_m_line_idx = c_m.req.line[SME_PAGE_LINES_LOG2-1:0];
    c_m_minor = c_m_line[SME_MINOR_W*c_m_line_idx+:SME_MINOR_W];
    c_m_major = c_m_line[SME_CTR_MAJOR_LSB+:SME_MAJOR_W];
    c_m_overflow = c_m.req.write && (c_m_minor == '1);
    c_m_write = 1'b0;
    c_m_new = c_m_line;
    case (c_m.op)
      COP_RSP: begin
        if (c_m.req.write && !c_m_overflow) begin
          c_m_write = 1'b1;
          c_m_new[SME_MINOR_W*c_m_line_idx+:SME_MINOR_W] = c_m_minor + 1'b1;
        end
      end
      COP_INSTALL: begin
        c_m_write = 1'b1;
        c_m_new   = c_m_install;
      end
      COP_BUMP: begin
        c_m_write = 1'b1;
        c_m_new   = sme_node_bump(c_m_line, c_m.slot);
      end
      default: ;
    endcase
  end

  // Counter responses
  assign meta.ctr_rsp_valid = (c_m.op == COP_RSP) || (c_m.op == COP_FAIL);
  assign meta.ctr_rsp_entry = c_m.req.entry;
  assign meta.ctr_rsp_major = c_m_major;
  assign meta.ctr_rsp_minor = c_m.req.write && !c_m_overflow ? c_m_minor + 1'b1 : c_m_minor;
  assign meta.ctr_rsp_overflow = (c_m.op == COP_RSP) && c_m_overflow;
  assign meta.ctr_rsp_fail = (c_m.op == COP_FAIL);

  // Walk start
  assign walk.start_valid = (c_m.op == COP_START);
  assign walk.start_walk = c_m.walk_slot;
  assign walk.start_page = c_m.page;
  assign walk.start_levels = c_m.levels;
  assign walk.start_mshr = c_m.mshr;
  assign walk.start_anchor = c_m.anchor;
  assign walk.start_anchor_mshr = c_m.anchor_mshr;
  assign walk.start_version = sme_node_version(c_m_line, c_m.slot);

  // Bump result
  assign walk.bump_rsp_valid = (c_m.op == COP_BUMP) || (c_m.op == COP_BUMPRSP);
  assign walk.bump_rsp_status = c_m.bump;
  assign walk.bump_rsp_anchor = c_m.levels;
  assign walk.bump_rsp_version = (c_m.op == COP_BUMP) ? sme_node_version(
      c_m_line, c_m.slot
  ) + 1'b1 : c_m.version;

  // ---------------------------------------------------------------------------------
  // Bank M, P stage

  logic pm_pick_valid;
  logic [SME_PEND_W-1:0] pm_pick;
  logic mi_pick_valid;
  sme_mshr_idx_t mi_pick;
  always_comb begin
    pm_pick_valid = 1'b0;
    pm_pick = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (pm_ready[p]) begin
        pm_pick_valid = 1'b1;
        pm_pick = SME_PEND_W'(p);
      end
    end
    mi_pick_valid = 1'b0;
    mi_pick = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      if (m_mac[x] && (m_state[x] == SME_MSHR_ARRIVED || m_state[x] == SME_MSHR_FAILED)) begin
        mi_pick_valid = 1'b1;
        mi_pick = sme_mshr_idx_t'(x);
      end
    end
  end

  logic sel_m_install;
  logic sel_m_pend;
  logic sel_m_trk;
  logic m_l_busy_install;
  always_comb begin
    sel_m_install = enable && mi_pick_valid && !m_l_busy_install;
    sel_m_pend = enable && !sel_m_install && pm_pick_valid;
    sel_m_trk = enable_trk && !sel_m_install && !pm_pick_valid && meta.mac_req_valid &&
        pm_free_count >= 2;
  end
  assign meta.mac_req_ready = enable_trk && !sel_m_install && !pm_pick_valid && pm_free_count >= 2;

  req_t m_p_req;
  always_comb begin
    if (sel_m_pend) begin
      m_p_req = pm_req[pm_pick];
    end else begin
      m_p_req.write = meta.mac_req_write;
      m_p_req.line  = meta.mac_req_line;
      m_p_req.keyid = meta.mac_req_keyid;
      m_p_req.entry = meta.mac_req_entry;
      m_p_req.tag   = meta.mac_req_tag;
    end
  end

  logic                           m_l_valid;
  min_e                           m_l_in;
  req_t                           m_l_req;
  logic                           m_l_pend;
  logic          [SME_PEND_W-1:0] m_l_pend_idx;
  sme_mshr_idx_t                  m_l_mshr;
  sme_line_t                      m_l_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      m_l_valid <= 1'b0;
    end else begin
      m_l_valid <= sel_m_install || sel_m_pend || sel_m_trk;
    end
  end

  always_ff @(posedge clk) begin
    m_l_in <= sel_m_install ? MIN_INSTALL : (sel_m_pend && pm_fail[pm_pick]) ? MIN_FAIL : MIN_REQ;
    m_l_req <= m_p_req;
    m_l_pend <= sel_m_pend;
    m_l_pend_idx <= pm_pick;
    m_l_mshr <= mi_pick;
    m_l_line <= sel_m_install ? m_line[mi_pick] :
        geom.mac_base + ((m_p_req.line & geom.index_mask) >> 3);
  end

  // The install in L cannot be picked again before its MSHR is free
  assign m_l_busy_install = m_l_valid && m_l_in == MIN_INSTALL && m_l_mshr == mi_pick;

  // ---------------------------------------------------------------------------------
  // Bank M, L stage

  set_t                           ml_set;
  logic                           ml_way_hit;
  way_t                           ml_way;
  logic                           ml_mshr_hit;
  sme_mshr_idx_t                  ml_mshr;
  logic                           ml_wb_hit;
  sme_wb_idx_t                    ml_wb;
  logic          [           2:0] ml_slot;
  way_t                           ml_vic;
  logic                           ml_vic_dirty;
  logic                           ml_wb_free;
  sme_wb_idx_t                    ml_wb_new;
  logic                           ml_mshr_ok;
  sme_mshr_idx_t                  ml_mshr_new;
  logic          [SME_PEND_W-1:0] ml_pm_new;

  always_comb begin
    logic [SME_MSHRS-1:0] avail;
    ml_set = set_of(m_l_line);
    ml_slot = 3'(m_l_req.line);
    ml_way_hit = 1'b0;
    ml_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (b_mask[ml_set][w] != '0 && b_tag[ml_set][w] == tag_of(m_l_line)) begin
        ml_way_hit = 1'b1;
        ml_way = way_t'(w);
      end
    end
    ml_mshr_hit = 1'b0;
    ml_mshr = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (!m_free[x] && m_mac[x] && m_line[x] == m_l_line) begin
        ml_mshr_hit = 1'b1;
        ml_mshr = sme_mshr_idx_t'(x);
      end
    end
    ml_wb_hit = 1'b0;
    ml_wb = '0;
    for (int unsigned e = SME_WB_BANK; e < SME_WB; e++) begin
      if (w_state[e] != SME_WB_FREE && w_line[e] == m_l_line) begin
        ml_wb_hit = 1'b1;
        ml_wb = sme_wb_idx_t'(e);
      end
    end

    // Victim: a free way first, then round robin
    ml_vic = b_rr[ml_set];
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (b_mask[ml_set][w] == '0) ml_vic = way_t'(w);
    end
    ml_vic_dirty = (b_mask[ml_set][ml_vic] != '0) && b_dirty[ml_set][ml_vic];

    ml_wb_free = 1'b0;
    ml_wb_new = '0;
    for (int e = SME_WB - 1; e >= int'(SME_WB_BANK); e--) begin
      if (w_state[e] == SME_WB_FREE) begin
        ml_wb_free = 1'b1;
        ml_wb_new  = sme_wb_idx_t'(e);
      end
    end

    // MAC misses leave the walk share of the MSHRs alone
    avail = m_free;
    if (c_alloc) begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        for (int unsigned j = 0; j < SME_CHAIN; j++) begin
          if (sme_level_t'(j) < lk_anchor && lk_pick[j] == SME_MSHR_W'(x)) avail[x] = 1'b0;
        end
      end
    end
    ml_mshr_ok  = (m_free_count > CNT_W'(SME_MSHRS_WALK + SME_CHAIN));
    ml_mshr_new = '0;
    for (int x = 0; x < int'(SME_MSHRS); x++) begin
      if (avail[x]) ml_mshr_new = sme_mshr_idx_t'(x);
    end

    ml_pm_new = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (!pm_valid[p]) ml_pm_new = SME_PEND_W'(p);
    end
  end

  // Decisions
  typedef enum logic [2:0] {
    MOP_NONE   = 3'd0,
    MOP_RSP    = 3'd1,
    MOP_MSHR   = 3'd2,
    MOP_FAIL   = 3'd3,
    MOP_VICTIM = 3'd4,
    MOP_MOVE   = 3'd5
  } mop_e;

  logic          [SME_MAC_SLOT_W-1:0] ml_value;
  mop_e                               mo_op;
  logic                               mo_rd;
  logic          [      SME_COLS-1:0] mo_wr;
  sme_data_t                          mo_wr_data;
  logic                               mo_pend_write;
  logic          [    SME_PEND_W-1:0] mo_pend_slot;
  wait_e                              mo_pend_kind;
  sme_mshr_idx_t                      mo_pend_idx;
  logic                               mo_pend_free;
  logic                               mo_way_write;
  logic                               mo_way_new;
  logic          [               7:0] mo_way_mask;
  logic                               mo_way_dirty;
  way_t                               mo_way;
  logic                               mo_wb_alloc;
  logic                               mo_mshr_alloc;
  logic                               mo_mshr_move;
  logic                               mo_mshr_write;
  logic                               mo_mshr_free;

  assign ml_value = {1'b0, m_l_req.keyid, m_l_req.tag};

  always_comb begin
    logic [7:0] install_mask;
    mo_op = MOP_NONE;
    mo_rd = 1'b0;
    mo_wr = '0;
    mo_wr_data = {SME_COLS{ml_value}};
    mo_pend_write = 1'b0;
    mo_pend_slot = m_l_pend ? m_l_pend_idx : ml_pm_new;
    mo_pend_kind = WAIT_RETRY;
    mo_pend_idx = '0;
    mo_pend_free = 1'b0;
    mo_way_write = 1'b0;
    mo_way_new = 1'b0;
    mo_way_mask = '0;
    mo_way_dirty = 1'b0;
    mo_way = ml_way;
    mo_wb_alloc = 1'b0;
    mo_mshr_alloc = 1'b0;
    mo_mshr_move = 1'b0;
    mo_mshr_write = 1'b0;
    mo_mshr_free = 1'b0;
    install_mask = m_poison[m_l_mshr] ? m_mask[m_l_mshr] : '1;

    if (m_l_valid) begin
      case (m_l_in)
        MIN_FAIL: begin
          mo_op = MOP_FAIL;
        end

        MIN_REQ: begin
          if (!m_l_req.write) begin
            if (ml_way_hit && b_mask[ml_set][ml_way][ml_slot]) begin
              mo_op = MOP_RSP;
              mo_rd = 1'b1;
              mo_pend_free = m_l_pend;
            end else if (ml_way_hit && ml_mshr_ok) begin
              // Partly valid line moves into an MSHR for its fill
              mo_op = MOP_MOVE;
              mo_rd = 1'b1;
              mo_way_write = 1'b1;
              mo_mshr_alloc = 1'b1;
              mo_mshr_move = 1'b1;
              mo_pend_write = 1'b1;
              mo_pend_kind = WAIT_MSHR;
              mo_pend_idx = ml_mshr_new;
            end else if (ml_way_hit) begin
              mo_pend_write = 1'b1;
            end else if (ml_mshr_hit && m_mask[ml_mshr][ml_slot]) begin
              mo_op = MOP_MSHR;
              mo_pend_free = m_l_pend;
            end else if (ml_mshr_hit && m_state[ml_mshr] == SME_MSHR_FAILED) begin
              mo_op = MOP_FAIL;
              mo_pend_free = m_l_pend;
            end else if (ml_mshr_hit) begin
              mo_pend_write = 1'b1;
              mo_pend_kind  = WAIT_MSHR;
              mo_pend_idx   = ml_mshr;
            end else if (ml_wb_hit) begin
              mo_pend_write = 1'b1;
              mo_pend_kind  = WAIT_WB;
              mo_pend_idx   = sme_mshr_idx_t'(ml_wb);
            end else if (ml_mshr_ok) begin
              mo_mshr_alloc = 1'b1;
              mo_pend_write = 1'b1;
              mo_pend_kind  = WAIT_MSHR;
              mo_pend_idx   = ml_mshr_new;
            end else begin
              mo_pend_write = 1'b1;
            end
          end else begin
            if (ml_way_hit) begin
              mo_wr[ml_slot] = 1'b1;
              mo_way_write = 1'b1;
              mo_way_mask = b_mask[ml_set][ml_way] | (8'd1 << ml_slot);
              mo_way_dirty = 1'b1;
              mo_pend_free = m_l_pend;
            end else if (ml_mshr_hit) begin
              mo_mshr_write = 1'b1;
              mo_pend_free  = m_l_pend;
            end else if (ml_wb_hit) begin
              mo_pend_write = 1'b1;
              mo_pend_kind  = WAIT_WB;
              mo_pend_idx   = sme_mshr_idx_t'(ml_wb);
            end else if (!ml_vic_dirty || ml_wb_free) begin
              // Write-validate: the line starts with this slot alone
              mo_way = ml_vic;
              mo_way_write = 1'b1;
              mo_way_new = 1'b1;
              mo_way_mask = 8'd1 << ml_slot;
              mo_way_dirty = 1'b1;
              mo_wr[ml_slot] = 1'b1;
              mo_rd = ml_vic_dirty;
              mo_wb_alloc = ml_vic_dirty;
              mo_op = ml_vic_dirty ? MOP_VICTIM : MOP_NONE;
              mo_pend_free = m_l_pend;
            end else begin
              mo_pend_write = 1'b1;
            end
          end
        end

        MIN_INSTALL: begin
          if (install_mask == '0) begin
            mo_mshr_free = 1'b1;
          end else if (!ml_vic_dirty || ml_wb_free) begin
            mo_way = ml_vic;
            mo_way_write = 1'b1;
            mo_way_new = 1'b1;
            mo_way_mask = install_mask;
            mo_way_dirty = m_dirty[m_l_mshr];
            mo_wr = '1;
            mo_wr_data = m_data[m_l_mshr];
            mo_rd = ml_vic_dirty;
            mo_wb_alloc = ml_vic_dirty;
            mo_op = ml_vic_dirty ? MOP_VICTIM : MOP_NONE;
            mo_mshr_free = 1'b1;
          end
        end

        default: ;
      endcase
    end
  end

  // Bank M data array, every access in L so that no forwarding is needed
  sme_data_t b_rd_data;
  sme_mcache_lines #(
      .DEPTH(DEPTH)
  ) u_lines_m (
      .clk    (clk),
      .rd_en  (mo_rd),
      .rd_addr(addr_of(ml_set, mo_way)),
      .rd_data(b_rd_data),
      .wr_en  (mo_wr),
      .wr_addr(addr_of(ml_set, mo_way)),
      .wr_data(mo_wr_data)
  );

  // S1 stage
  mop_e                               ms_op;
  logic          [       ENTRY_W-1:0] ms_entry;
  logic          [               2:0] ms_slot;
  logic          [SME_MAC_SLOT_W-1:0] ms_mshr_slot;
  sme_wb_idx_t                        ms_wb;
  sme_mshr_idx_t                      ms_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ms_op <= MOP_NONE;
    end else begin
      ms_op <= mo_op;
    end
  end

  always_ff @(posedge clk) begin
    ms_entry <= m_l_req.entry;
    ms_slot <= ml_slot;
    ms_mshr_slot <= m_data[ml_mshr][SME_MAC_SLOT_W*ml_slot+:SME_MAC_SLOT_W];
    ms_wb <= ml_wb_new;
    ms_mshr <= ml_mshr_new;
  end

  assign meta.mac_rsp_valid = (ms_op == MOP_RSP) || (ms_op == MOP_MSHR) || (ms_op == MOP_FAIL);
  assign meta.mac_rsp_entry = ms_entry;
  assign meta.mac_rsp_slot = (ms_op == MOP_MSHR) ? ms_mshr_slot :
      b_rd_data[SME_MAC_SLOT_W*ms_slot+:SME_MAC_SLOT_W];
  assign meta.mac_rsp_fail = (ms_op == MOP_FAIL);

  // ---------------------------------------------------------------------------------
  // DRAM side

  logic          ar_busy;
  sme_mshr_idx_t ar_cur;
  logic          ar_pick_valid;
  sme_mshr_idx_t ar_pick;
  logic          wr_busy;
  sme_wb_idx_t   wr_cur;
  logic          wr_pick_valid;
  sme_wb_idx_t   wr_pick;
  logic          ev_pick_valid;
  sme_wb_idx_t   ev_pick;

  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      if (m_state[x] == SME_MSHR_ALLOC) begin
        ar_pick_valid = 1'b1;
        ar_pick = sme_mshr_idx_t'(x);
      end
    end
    wr_pick_valid = 1'b0;
    wr_pick = '0;
    ev_pick_valid = 1'b0;
    ev_pick = '0;
    for (int e = SME_WB - 1; e >= 0; e--) begin
      if (w_state[e] == SME_WB_SEND) begin
        wr_pick_valid = 1'b1;
        wr_pick = sme_wb_idx_t'(e);
      end
      if (w_state[e] == SME_WB_NEEDWALK && w_ok[e]) begin
        ev_pick_valid = 1'b1;
        ev_pick = sme_wb_idx_t'(e);
      end
    end
  end

  assign dram.ar_valid = ar_busy;
  assign dram.ar_idx = SME_DRAM_IDX_W'(ar_cur);
  assign dram.ar_line = m_line[ar_cur];
  assign dram.w_valid = wr_busy;
  assign dram.w_idx = SME_DRAM_IDX_W'(wr_cur);
  assign dram.w_line = w_line[wr_cur];
  assign dram.w_data = w_data[wr_cur];
  assign dram.w_poison = 1'b0;
  always_comb begin
    for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
      dram.w_strb[8*s+:8] = {8{w_mask[wr_cur][s]}};
    end
  end

  sme_mshr_idx_t r_mshr;
  sme_wb_idx_t   b_wb;
  logic          r_bad;
  assign r_mshr = sme_mshr_idx_t'(dram.r_idx);
  assign b_wb = sme_wb_idx_t'(dram.b_idx);
  assign r_bad = dram.r_poison || (dram.r_resp != SME_RESP_OKAY);

  assign walk.log_valid = dram.r_valid && m_mac[r_mshr] && r_bad;
  assign walk.log_line = m_line[r_mshr];
  assign walk.wb_b_valid = dram.b_valid && (b_wb < sme_wb_idx_t'(SME_WB_BANK));
  assign walk.wb_b_idx = b_wb;

  assign walk.evict_valid = ev_pick_valid && !inval.req;
  assign walk.evict_wb = ev_pick;
  assign walk.evict_level = w_level[ev_pick];
  assign walk.evict_page = w_page[ev_pick];

  // ---------------------------------------------------------------------------------
  // Invalidation

  logic drained;
  logic inval_sent;
  always_comb begin
    drained = (walk_busy == '0) && !walk.busy && !ar_busy && !wr_busy && !c_l_valid &&
        (c_r.op == COP_NONE) && (c_m.op == COP_NONE) && !c_w_valid && !m_l_valid &&
        (ms_op == MOP_NONE) && (m_free_count == CNT_W'(SME_MSHRS));
    for (int unsigned e = 0; e < SME_WB; e++) begin
      if (w_state[e] == SME_WB_SENT) drained = 1'b0;
    end
  end
  assign inval_clear = inval.req && drained && !inval_sent;
  assign walk.clear_top = inval_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_sent <= 1'b0;
      inval.done <= 1'b0;
    end else begin
      inval.done <= inval_clear;
      if (inval_clear) inval_sent <= 1'b1;
      else if (!inval.req) inval_sent <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------
  // Control state

  logic freed;
  always_comb begin
    freed = c_install || mo_mshr_free || (walk.walk_done != '0) || dram.b_valid ||
        walk.evbuf_release;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (m_state[x] == SME_MSHR_FAILED && !m_mac[x] && m_deps[x] == '0) freed = 1'b1;
    end
  end

  sme_line_t  vic_line;
  sme_level_t vic_level;
  sme_line_t  vic_index;
  sme_line_t  mvic_line;
  assign vic_line  = {c_tag[ins_set][ins_way], ins_set};
  assign vic_level = c_level[ins_set][ins_way];
  assign vic_index = vic_line - geom.level_base[vic_level];
  assign mvic_line = {b_tag[ml_set][ml_vic], ml_set};

  always_ff @(posedge clk) begin
    if (!rst_n || inval_clear) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        c_valid[s] <= '0;
        c_dirty[s] <= '0;
        c_pin[s] <= '0;
        c_rr[s] <= '0;
        b_dirty[s] <= '0;
        b_rr[s] <= '0;
        for (int unsigned w = 0; w < WAYS; w++) begin
          b_mask[s][w] <= '0;
        end
      end
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        m_state[x] <= SME_MSHR_FREE;
        m_deps[x]  <= '0;
      end
      m_mac <= '0;
      m_dirty <= '0;
      m_poison <= '0;
      for (int unsigned e = 0; e < SME_WB; e++) begin
        w_state[e] <= SME_WB_FREE;
      end
      w_ok <= '0;
      e_valid <= '0;
      pc_valid <= '0;
      pc_busy <= '0;
      pc_go <= '0;
      pc_fail <= '0;
      pm_valid <= '0;
      pm_busy <= '0;
      pm_go <= '0;
      pm_fail <= '0;
      walk_busy <= '0;
      progress <= 1'b0;
      ar_busy <= 1'b0;
      ar_cur <= '0;
      wr_busy <= 1'b0;
      wr_cur <= '0;
    end else begin
      progress <= freed;

      // Bank C tags
      if (c_set_dirty) c_dirty[c_dirty_set][c_dirty_way] <= 1'b1;
      if (c_install) begin
        c_valid[ins_set][ins_way] <= 1'b1;
        c_dirty[ins_set][ins_way] <= m_dirty[c_l_mshr];
        c_pin[ins_set][ins_way] <= 1'b0;
        c_tag[ins_set][ins_way] <= tag_of(ins_line);
        c_level[ins_set][ins_way] <= m_level[c_l_mshr];
        c_rr[ins_set] <= ins_way + 1'b1;
      end
      if (pin_enable && c_m.op == COP_RSP && c_m_overflow) c_pin[c_m.set][c_m.way] <= 1'b1;
      if (unpin_valid) begin
        for (int unsigned w = 0; w < WAYS; w++) begin
          if (c_tag[set_of(unpin_line)][w] == tag_of(unpin_line))
            c_pin[set_of(unpin_line)][w] <= 1'b0;
        end
      end

      // Bank M tags
      if (mo_way_write) begin
        b_mask[ml_set][mo_way]  <= mo_way_mask;
        b_dirty[ml_set][mo_way] <= mo_way_dirty;
        if (mo_way_new) begin
          b_tag[ml_set][mo_way] <= tag_of(m_l_line);
          b_rr[ml_set] <= mo_way + 1'b1;
        end
      end

      // MSHRs
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (m_state[x] == SME_MSHR_FAILED && !m_mac[x] && m_deps[x] == '0) begin
          m_state[x] <= SME_MSHR_FREE;
        end
        if (walk.mshr_verify[x]) m_state[x] <= SME_MSHR_VERIFIED;
        if (walk.mshr_fail[x]) m_state[x] <= SME_MSHR_FAILED;
        if (dram.r_valid && r_mshr == SME_MSHR_W'(x)) begin
          m_poison[x] <= r_bad;
          m_state[x]  <= (m_mac[x] && r_bad) ? SME_MSHR_FAILED : SME_MSHR_ARRIVED;
          if (m_mac[x] && !r_bad) m_mask[x] <= '1;
        end
        if (ar_busy && dram.ar_ready && ar_cur == SME_MSHR_W'(x)) m_state[x] <= SME_MSHR_FETCH;
        if (ms_op == MOP_MOVE && ms_mshr == SME_MSHR_W'(x)) m_state[x] <= SME_MSHR_ALLOC;
      end
      if (c_dep && !(walk.release_valid && walk.release_mshr == c_dep_idx)) begin
        m_deps[c_dep_idx] <= m_deps[c_dep_idx] + 1'b1;
      end
      if (walk.release_valid && !(c_dep && walk.release_mshr == c_dep_idx)) begin
        m_deps[walk.release_mshr] <= m_deps[walk.release_mshr] - 1'b1;
      end
      if (c_alloc) begin
        for (int unsigned j = 0; j < SME_CHAIN; j++) begin
          if (sme_level_t'(j) < lk_anchor) begin
            m_state[lk_pick[j]] <= SME_MSHR_ALLOC;
            m_line[lk_pick[j]] <= c_l_chain[j];
            m_mac[lk_pick[j]] <= 1'b0;
            m_level[lk_pick[j]] <= sme_level_t'(j);
            m_dirty[lk_pick[j]] <= 1'b0;
            m_poison[lk_pick[j]] <= 1'b0;
            m_deps[lk_pick[j]] <= '0;
          end
        end
      end
      if (c_install) m_state[c_l_mshr] <= SME_MSHR_FREE;
      if (c_mshr_bump) m_dirty[c_mshr_bump_idx] <= 1'b1;
      if (mo_mshr_alloc) begin
        m_state[ml_mshr_new] <= mo_mshr_move ? SME_MSHR_MOVING : SME_MSHR_ALLOC;
        m_line[ml_mshr_new] <= m_l_line;
        m_mac[ml_mshr_new] <= 1'b1;
        m_level[ml_mshr_new] <= '0;
        m_mask[ml_mshr_new] <= mo_mshr_move ? b_mask[ml_set][ml_way] : '0;
        m_dirty[ml_mshr_new] <= mo_mshr_move && b_dirty[ml_set][ml_way];
        m_poison[ml_mshr_new] <= 1'b0;
        m_deps[ml_mshr_new] <= '0;
      end
      if (mo_mshr_write) begin
        m_mask[ml_mshr][ml_slot] <= 1'b1;
        m_dirty[ml_mshr] <= 1'b1;
      end
      if (mo_mshr_free) m_state[m_l_mshr] <= SME_MSHR_FREE;

      // Read address, held until taken
      if (!ar_busy) begin
        ar_busy <= ar_pick_valid;
        ar_cur  <= ar_pick;
      end else if (dram.ar_ready) begin
        ar_busy <= 1'b0;
      end

      // Write-back buffer
      if (c_wb_alloc) begin
        w_state[lk_wb_new] <= SME_WB_FILLING;
        w_line[lk_wb_new] <= vic_line;
        w_level[lk_wb_new] <= vic_level;
        w_page[lk_wb_new] <= SME_PAGE_W'(vic_index << (3 * vic_level));
        w_mask[lk_wb_new] <= '1;
        w_ok[lk_wb_new] <= 1'b0;
      end
      if (c_m.op == COP_INSTALL && c_m.victim) begin
        w_state[c_m.wb] <= SME_WB_NEEDWALK;
        w_ok[c_m.wb] <= 1'b1;
      end
      if (mo_wb_alloc) begin
        w_state[ml_wb_new] <= SME_WB_FILLING;
        w_line[ml_wb_new] <= mvic_line;
        w_level[ml_wb_new] <= '0;
        w_page[ml_wb_new] <= '0;
        w_mask[ml_wb_new] <= b_mask[ml_set][ml_vic];
        w_ok[ml_wb_new] <= 1'b0;
      end
      if (ms_op == MOP_VICTIM) begin
        w_state[ms_wb] <= SME_WB_SEND;
        w_ok[ms_wb] <= 1'b1;
      end
      if (walk.evict_valid && walk.evict_ready) w_state[walk.evict_wb] <= SME_WB_WALKING;
      if (walk.wb_tag_valid) w_state[walk.wb_tag_idx] <= SME_WB_SEND;
      if (walk.wb_stuck_valid) w_state[walk.wb_stuck_idx] <= SME_WB_STUCK;
      if (!wr_busy) begin
        wr_busy <= wr_pick_valid;
        wr_cur  <= wr_pick;
        if (wr_pick_valid) w_state[wr_pick] <= SME_WB_SENT;
      end else if (dram.w_ready) begin
        wr_busy <= 1'b0;
      end
      if (dram.b_valid) w_state[b_wb] <= SME_WB_FREE;

      // Eviction buffers
      if (walk.evbuf_release) e_valid <= '0;
      if (c_evb_alloc) begin
        for (int unsigned j = 1; j < SME_CHAIN; j++) begin
          if (sme_level_t'(j) > c_l_level && sme_level_t'(j) < lk_anchor) begin
            e_valid[j] <= 1'b1;
            e_line[j]  <= c_l_chain[j];
          end
        end
      end

      // Walk slots
      if (c_alloc) walk_busy[lk_walk] <= 1'b1;
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        if (walk.walk_done[w]) walk_busy[w] <= 1'b0;
      end

      // Pending requests, bank C
      for (int unsigned p = 0; p < SME_PEND; p++) begin
        if (pc_valid[p] && !pc_busy[p] && !pc_go[p] && !pc_fail[p]) begin
          case (pc_wait[p])
            WAIT_MSHR: begin
              if (m_state[pc_idx[p]] == SME_MSHR_FAILED) pc_fail[p] <= 1'b1;
              else if (m_state[pc_idx[p]] == SME_MSHR_FREE) pc_go[p] <= 1'b1;
            end
            WAIT_WB: begin
              if (w_state[SME_WB_W'(pc_idx[p])] == SME_WB_FREE) pc_go[p] <= 1'b1;
            end
            default: begin
              if (progress) pc_go[p] <= 1'b1;
            end
          endcase
        end
      end
      if (sel_c_pend) begin
        pc_busy[pc_pick] <= 1'b1;
        if (pc_fail[pc_pick]) pc_valid[pc_pick] <= 1'b0;
      end
      if (c_pend_write) begin
        pc_valid[c_pend_slot] <= 1'b1;
        pc_busy[c_pend_slot] <= 1'b0;
        pc_go[c_pend_slot] <= 1'b0;
        pc_fail[c_pend_slot] <= 1'b0;
        pc_req[c_pend_slot] <= c_l_req;
        pc_wait[c_pend_slot] <= c_pend_kind;
        pc_idx[c_pend_slot] <= c_pend_idx;
      end
      if (c_pend_free) pc_valid[c_l_pend_idx] <= 1'b0;

      // Pending requests, bank M
      for (int unsigned p = 0; p < SME_PEND; p++) begin
        if (pm_valid[p] && !pm_busy[p] && !pm_go[p] && !pm_fail[p]) begin
          case (pm_wait[p])
            WAIT_MSHR: begin
              if (m_state[pm_idx[p]] == SME_MSHR_FAILED) pm_fail[p] <= !pm_req[p].write;
              else if (m_state[pm_idx[p]] == SME_MSHR_FREE) pm_go[p] <= 1'b1;
            end
            WAIT_WB: begin
              if (w_state[SME_WB_W'(pm_idx[p])] == SME_WB_FREE) pm_go[p] <= 1'b1;
            end
            default: begin
              if (progress) pm_go[p] <= 1'b1;
            end
          endcase
        end
      end
      if (sel_m_pend) begin
        pm_busy[pm_pick] <= 1'b1;
        if (pm_fail[pm_pick]) pm_valid[pm_pick] <= 1'b0;
      end
      if (mo_pend_write) begin
        pm_valid[mo_pend_slot] <= 1'b1;
        pm_busy[mo_pend_slot] <= 1'b0;
        pm_go[mo_pend_slot] <= 1'b0;
        pm_fail[mo_pend_slot] <= 1'b0;
        pm_req[mo_pend_slot] <= m_l_req;
        pm_wait[mo_pend_slot] <= mo_pend_kind;
        pm_idx[mo_pend_slot] <= mo_pend_idx;
      end
      if (mo_pend_free) pm_valid[m_l_pend_idx] <= 1'b0;
    end
  end

  // Line data of MSHRs and write-back entries
  always_ff @(posedge clk) begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (dram.r_valid && r_mshr == SME_MSHR_W'(x) && !(m_mac[x] && r_bad)) begin
        for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
          if (!m_mac[x] || !m_mask[x][s]) begin
            m_data[x][SME_MAC_SLOT_W*s+:SME_MAC_SLOT_W] <= dram.r_data[SME_MAC_SLOT_W*s+:SME_MAC_SLOT_W];
          end
        end
      end
      if (ms_op == MOP_MOVE && ms_mshr == SME_MSHR_W'(x)) m_data[x] <= b_rd_data;
    end
    if (mo_mshr_write) m_data[ml_mshr][SME_MAC_SLOT_W*ml_slot+:SME_MAC_SLOT_W] <= ml_value;
    if (c_mshr_bump) m_data[c_mshr_bump_idx] <= sme_node_bump(m_data[c_mshr_bump_idx], c_bump_slot);

    if (c_m.op == COP_INSTALL && c_m.victim) w_data[c_m.wb] <= c_m_line;
    if (ms_op == MOP_VICTIM) w_data[ms_wb] <= b_rd_data;
    if (c_wb_bump) w_data[c_wb_bump_idx] <= sme_node_bump(w_data[c_wb_bump_idx], c_bump_slot);
    if (walk.wb_tag_valid) w_data[walk.wb_tag_idx][SME_META_TAG_LSB+:SME_TAG_W] <= walk.wb_tag;
  end

endmodule
