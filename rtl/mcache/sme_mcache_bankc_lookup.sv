// Stages P, T and C of bank C with its tag arrays. P picks one pass and computes its
// line, T takes the set that the arrays read, and C compares the tags, whose hit D gets
// a clock later. Every tag write made while a pass travels to D is forwarded into the
// set it carries, so D always decides on current tags.
module sme_mcache_bankc_lookup
  import sme_pkg::*;
  import sme_meta_pkg::*;
  import sme_mcache_bankc_pkg::*;
#(
    parameter  type         req_t   = logic,
    parameter  type         ways_t  = logic,
    parameter  int unsigned ENTRY_W = 7,
    parameter  int unsigned SETS    = 64,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned WAY_W   = $clog2(WAYS),
    localparam int unsigned TAGF_W  = SME_LINE_W - SET_W
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      enable,
    input logic      enable_trk,
    input sme_geom_t geom,

    // Passes offered to P
    input  logic                           req_valid,
    output logic                           req_ready,
    input  logic                           req_inc,
    input  logic                           req_roll,
    input  sme_line_t                      req_line,
    input  sme_keyid_t                     req_keyid,
    input  logic          [   ENTRY_W-1:0] req_entry,
    input  logic                           install_valid,
    output logic                           install_ready,
    input  sme_mshr_idx_t                  install_mshr,
    input  logic                           bump_valid,
    output logic                           bump_ready,
    input  sme_level_t                     bump_level,
    input  sme_page_t                      bump_page,
    input  sme_line_t                      mshr_line    [SME_MSHRS],
    input  sme_level_t                     mshr_level   [SME_MSHRS],
    input  logic                           unpin_valid,
    input  sme_line_t                      unpin_line,
    input  logic                           search_valid,
    input  logic          [SME_WALK_W-1:0] search_pick,
    input  sme_page_t                      search_page,
    input  sme_level_t                     search_level,
    input  logic                           bs_probe,
    input  logic                           bs_busy,
    input  sme_page_t                      bs_page,
    input  sme_level_t                     bs_level,
    input  logic                           pf_valid,
    input  logic                           pf_urgent,
    input  sme_page_t                      pf_page,
    output logic                           sel_search,
    output logic                           sel_bump,
    output logic                           sel_bs,
    output logic                           sel_pf,
    output logic                           pass_taken,

    // Passes in T and C
    output logic      t_valid,
    output sme_cin_e  t_in,
    output sme_line_t t_line,
    output logic      c_valid,
    output sme_cin_e  c_in,
    output sme_line_t c_line,

    // Pass in D
    output logic                           d_valid,
    output sme_cin_e                       d_in,
    output req_t                           d_req,
    output sme_page_t                      d_page,
    output sme_level_t                     d_level,
    output sme_line_t                      d_line,
    output logic          [SME_WALK_W-1:0] d_walk,
    output sme_mshr_idx_t                  d_mshr,
    output ways_t                          d_ways,
    output logic                           d_way_hit,
    output logic          [     WAY_W-1:0] d_way,
    output sme_line_t                      d_chain  [SME_CHAIN],

    // Tag writes from D and M
    input  logic                    ins_we,
    input  logic       [ SET_W-1:0] ins_set,
    input  logic       [ WAY_W-1:0] ins_way,
    input  logic                    ins_dirty_new,
    input  logic                    ins_pin_new,
    input  logic                    ins_unused_new,
    input  logic       [TAGF_W-1:0] ins_tag,
    input  sme_level_t              ins_level,
    input  logic                    set_dirty,
    input  logic       [ SET_W-1:0] dirty_set,
    input  logic       [ WAY_W-1:0] dirty_way,
    input  logic                    undirty,
    input  logic                    pin_we,
    input  logic       [ SET_W-1:0] m_set,
    input  logic       [ WAY_W-1:0] m_way,
    input  logic                    unpin_we,
    input  logic       [ SET_W-1:0] unpin_set,
    input  logic       [ WAY_W-1:0] unpin_way,
    input  logic                    use_we,
    input  logic       [ SET_W-1:0] use_set,
    input  logic       [ WAY_W-1:0] use_way,
    output logic                    last_ins,
    output logic       [ WAY_W-1:0] last_way,

    output logic busy
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAGF_W-1:0] tagf_t;

  // Each helper takes the whole line and keeps its own field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(sme_line_t line);
    return line[SET_W-1:0];
  endfunction

  function automatic tagf_t tag_of(sme_line_t line);
    return line[SME_LINE_W-1:SET_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic sme_page_t page_of(sme_line_t index_mask, sme_line_t line);
    sme_line_t index;
    index = line & index_mask;
    return SME_PAGE_W'(index >> SME_PAGE_LINES_LOG2);
  endfunction

  function automatic ways_t forward(ways_t ways, set_t set);
    ways_t next;
    next = ways;
    if (undirty && m_set == set) next.dirty[m_way] = 1'b0;
    if (set_dirty && dirty_set == set) next.dirty[dirty_way] = 1'b1;
    if (ins_we && ins_set == set) begin
      next.valid[ins_way]  = 1'b1;
      next.dirty[ins_way]  = ins_dirty_new;
      next.pin[ins_way]    = ins_pin_new;
      next.unused[ins_way] = ins_unused_new;
      next.level[ins_way]  = ins_level;
      next.tag[ins_way]    = ins_tag;
      next.rr              = ins_way + 1'b1;
    end
    if (pin_we && m_set == set) next.pin[m_way] = 1'b1;
    if (unpin_we && unpin_set == set) next.pin[unpin_way] = 1'b0;
    if (use_we && use_set == set) next.unused[use_way] = 1'b0;
    return next;
  endfunction

  // ---------------------------------------------------------------------------------
  // P: pick one line

  sme_line_t p_line;
  logic      up_valid;
  sme_line_t up_line;
  logic      sel_unpin;
  logic      sel_install;
  logic      sel_trk;

  // A bump can ask while another walk's bump still climbs, and it then must not let a
  // tracker request in past it
  logic      bump_go;
  assign bump_go = bump_valid && !bs_busy;

  always_comb begin
    sel_unpin = 1'b0;
    sel_bs = 1'b0;
    sel_search = 1'b0;
    sel_install = 1'b0;
    sel_bump = 1'b0;
    sel_trk = 1'b0;
    sel_pf = 1'b0;
    if (enable) begin
      if (up_valid) begin
        sel_unpin = 1'b1;
      end else if (bs_probe) begin
        sel_bs = 1'b1;
      end else if (pf_valid && pf_urgent) begin
        sel_pf = 1'b1;
      end else if (search_valid) begin
        sel_search = 1'b1;
      end else if (install_valid) begin
        sel_install = 1'b1;
      end else if (bump_go) begin
        sel_bump = 1'b1;
      end else if (enable_trk && req_valid) begin
        sel_trk = 1'b1;
      end else if (pf_valid) begin
        sel_pf = 1'b1;
      end
    end
  end

  // Passes that went ahead of a waiting prefetch
  assign pass_taken = sel_unpin || sel_bs || sel_search || sel_install || sel_bump || sel_trk;

  // Unpin waiting for its pass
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

  assign req_ready = enable && enable_trk && !up_valid && !bs_probe &&
      !(pf_valid && pf_urgent) && !search_valid && !install_valid && !bump_go;
  assign install_ready = sel_install;
  assign bump_ready = sel_bump;

  req_t       p_req;
  sme_page_t  p_page;
  sme_level_t p_level;
  sme_cin_e   p_in;
  always_comb begin
    p_req = '0;
    p_req.write = req_inc;
    p_req.line = req_line;
    p_req.keyid = req_keyid;
    p_req.entry = req_entry;
    // A counter request has no tag, so a roll rides in the tag field
    p_req.tag = SME_TAG_W'(req_roll);

    p_in = SME_CIN_TRK;
    p_page = page_of(geom.index_mask, p_req.line);
    p_level = '0;
    if (sel_unpin) begin
      p_in = SME_CIN_UNPIN;
    end else if (sel_bs) begin
      p_in = SME_CIN_BUMP;
      p_page = bs_page;
      p_level = bs_level;
    end else if (sel_search) begin
      p_in = SME_CIN_SEARCH;
      p_page = search_page;
      p_level = search_level;
    end else if (sel_install) begin
      p_in = SME_CIN_INSTALL;
      p_level = mshr_level[install_mshr];
    end else if (sel_bump) begin
      p_in = SME_CIN_BUMP;
      p_page = bump_page;
      p_level = bump_level + 1'b1;
    end else if (sel_pf) begin
      p_in   = SME_CIN_PF;
      p_page = pf_page;
    end

  end

  // Every source's line is worked out beside the pick, which then only selects one. A
  // chain line behind the page and level selects made P the slowest stage of the bank.
  sme_line_t trk_line;
  sme_line_t bs_line;
  sme_line_t search_line;
  sme_line_t install_line;
  sme_line_t bump_line;
  sme_line_t pf_line;
  logic      sel_default;
  assign trk_line = sme_chain_line(geom, page_of(geom.index_mask, req_line), 0);
  assign bs_line = sme_chain_line(geom, bs_page, int'(bs_level));
  assign search_line = sme_chain_line(geom, search_page, int'(search_level));
  assign install_line = mshr_line[install_mshr];
  assign bump_line = sme_chain_line(geom, bump_page, int'(sme_level_t'(bump_level + 1'b1)));
  assign pf_line = sme_chain_line(geom, pf_page, 0);
  assign sel_default = !(sel_unpin || sel_bs || sel_search || sel_install || sel_bump || sel_pf);

  always_comb begin
    p_line = (up_line & {SME_LINE_W{sel_unpin}}) | (bs_line & {SME_LINE_W{sel_bs}}) |
        (search_line & {SME_LINE_W{sel_search}}) | (install_line & {SME_LINE_W{sel_install}}) |
        (bump_line & {SME_LINE_W{sel_bump}}) | (pf_line & {SME_LINE_W{sel_pf}}) |
        (trk_line & {SME_LINE_W{sel_default}});
  end

  // ---------------------------------------------------------------------------------
  // T: read the set

  req_t                           t_req;
  sme_page_t                      t_page;
  sme_level_t                     t_level;
  logic          [SME_WALK_W-1:0] t_walk;
  sme_mshr_idx_t                  t_mshr;
  ways_t                          t_ways;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= pass_taken || sel_pf;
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

  // ---------------------------------------------------------------------------------
  // C: tag compare here, MSHR and buffer compares next door

  req_t                           c_req;
  sme_page_t                      c_page;
  sme_level_t                     c_level;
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

  // Into D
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

  assign busy = t_valid || c_valid || d_valid || up_valid;

  // ---------------------------------------------------------------------------------
  // Tag arrays

  sme_mcache_bankc_tags #(
      .SETS(SETS)
  ) u_tags (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .read_set  (set_of(p_line)),
      .t_set     (set_of(t_line)),
      .t_valid   (t_ways.valid),
      .t_dirty   (t_ways.dirty),
      .t_pin     (t_ways.pin),
      .t_unused  (t_ways.unused),
      .t_rr      (t_ways.rr),
      .t_level   (t_ways.level),
      .t_tag     (t_ways.tag),
      .ins_we    (ins_we),
      .ins_set   (ins_set),
      .ins_way   (ins_way),
      .ins_dirty (ins_dirty_new),
      .ins_pin   (ins_pin_new),
      .ins_unused(ins_unused_new),
      .ins_tag   (ins_tag),
      .ins_level (ins_level),
      .row_level (d_ways.level),
      .row_tag   (d_ways.tag),
      .set_dirty (set_dirty),
      .dirty_set (dirty_set),
      .dirty_way (dirty_way),
      .undirty   (undirty),
      .pin_we    (pin_we),
      .m_set     (m_set),
      .m_way     (m_way),
      .unpin_we  (unpin_we),
      .unpin_set (unpin_set),
      .unpin_way (unpin_way),
      .use_we    (use_we),
      .use_set   (use_set),
      .use_way   (use_way),
      .last_ins  (last_ins),
      .last_way  (last_way)
  );

endmodule
