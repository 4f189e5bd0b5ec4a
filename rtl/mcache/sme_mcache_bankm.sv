// Bank M of the metadata cache: MAC lines, write-validate with a valid mask per slot.
// An operation is picked in P, reads its set in T, compares in L, and decides and
// reaches the data array in D. Reads that meet a MAC line in flight wait on its MSHR's
// list and are answered from the copy (sme_mcache_bankm_ans), while a write merges into
// the copy it meets and is answered once it has. The set read in T takes the writes of
// later decisions on its way to D, and the MSHR and write-back entry that the previous
// decision took are forwarded to D, so a decision never works from stale hits.
module sme_mcache_bankm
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
    localparam int unsigned LISTS   = SME_MSHRS + SME_WB_BANK + 1,
    localparam int unsigned LIST_W  = $clog2(LISTS)
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      enable,
    input logic      enable_trk,
    // Only the MAC base and the index mask are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input sme_geom_t geom,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      release_any,

    // MAC requests, pipeline responses and list answers
    input  logic                            req_valid,
    output logic                            req_ready,
    input  logic                            req_write,
    input  sme_line_t                       req_line,
    input  sme_keyid_t                      req_keyid,
    input  logic       [       ENTRY_W-1:0] req_entry,
    input  sme_tag_t                        req_tag,
    output logic                            rsp_valid,
    output logic       [       ENTRY_W-1:0] rsp_entry,
    output logic       [SME_MAC_SLOT_W-1:0] rsp_slot,
    output logic                            rsp_fail,
    output logic                            ans_valid,
    output logic       [       ENTRY_W-1:0] ans_entry,
    output logic       [SME_MAC_SLOT_W-1:0] ans_slot,
    output logic                            ans_fail,
    output logic                            ans_again,

    // Lookup into the MSHR file and the write-back buffer
    output sme_line_t                       look_line,
    input  logic                            mshr_hit,
    input  sme_mshr_idx_t                   mshr_hit_idx,
    input  logic                            wb_hit,
    input  sme_wb_idx_t                     wb_hit_idx,
    input  logic                            mshr_pick_valid,
    input  sme_mshr_idx_t                   mshr_pick,
    input  logic                            mshr_room,
    input  sme_mshr_state_e                 mshr_state     [SME_MSHRS],
    input  logic            [SME_MSHRS-1:0] mshr_mac,
    input  sme_line_t                       mshr_line      [SME_MSHRS],
    input  sme_data_t                       mshr_data      [SME_MSHRS],
    input  logic            [          7:0] mshr_mask      [SME_MSHRS],
    input  logic            [SME_MSHRS-1:0] mshr_dirty,
    input  logic            [SME_MSHRS-1:0] mshr_poison,
    input  sme_wb_state_e                   wb_state       [   SME_WB],
    input  logic                            wb_room,
    input  sme_wb_idx_t                     wb_new,
    input  logic                            wb_b,
    input  sme_wb_idx_t                     wb_b_idx,

    // MSHR and write-back updates
    output logic                               alloc,
    output sme_mshr_idx_t                      alloc_idx,
    output logic                               alloc_move,
    output sme_line_t                          alloc_line,
    output logic          [               7:0] alloc_mask,
    output logic                               alloc_dirty,
    output logic                               move,
    output sme_mshr_idx_t                      move_idx,
    output sme_data_t                          move_data,
    output logic                               mshr_write,
    output sme_mshr_idx_t                      mshr_write_idx,
    output logic          [               2:0] write_slot,
    output logic          [SME_MAC_SLOT_W-1:0] write_value,
    output logic                               release_mshr,
    output sme_mshr_idx_t                      release_idx,
    output logic                               wb_alloc,
    output sme_line_t                          wb_alloc_line,
    output logic          [               7:0] wb_alloc_mask,
    output logic                               wb_fill,
    output sme_wb_idx_t                        wb_fill_idx,
    output sme_data_t                          wb_fill_data,
    output logic                               wb_write,
    output sme_wb_idx_t                        wb_write_idx,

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

  typedef enum logic {
    IN_REQ     = 1'b0,
    IN_INSTALL = 1'b1
  } in_e;

  typedef enum logic [2:0] {
    OP_NONE   = 3'd0,
    OP_RSP    = 3'd1,
    OP_MSHR   = 3'd2,
    OP_FAIL   = 3'd3,
    OP_VICTIM = 3'd4,
    OP_MOVE   = 3'd5
  } op_e;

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

  // Tag arrays: tags in a RAM row per set, masks and the rest in flops
  typedef logic [WAYS-1:0][TAGF_W-1:0] row_t;

  logic [     7:0] tag_mask  [SETS] [WAYS];
  logic [WAYS-1:0] dirty     [SETS];
  way_t            rr        [SETS];
  row_t            row_read;
  row_t            row_write;

  // One set as read in T and carried to D
  typedef struct packed {
    logic [WAYS-1:0][7:0]        mask;
    logic [WAYS-1:0]             dirty;
    logic [WAYS-1:0][TAGF_W-1:0] tag;
    way_t                        rr;
  } ways_t;

  // Tag write of this clock's decision
  logic            way_write;
  logic            way_new;
  logic      [7:0] way_mask;
  logic            way_dirty;
  set_t            set;
  way_t            way;
  sme_line_t       d_line;

  function automatic ways_t forward(ways_t ways, set_t at);
    ways_t next;
    next = ways;
    if (way_write && set == at) begin
      next.mask[way]  = way_mask;
      next.dirty[way] = way_dirty;
      if (way_new) begin
        next.tag[way] = tag_of(d_line);
        next.rr       = way + 1'b1;
      end
    end
    return next;
  endfunction

  // ---------------------------------------------------------------------------------
  // P: MSHR installs first, then the tracker

  logic          [    LISTS-1:0] nonempty;

  // A line installs once its list has been answered, and a poisoned one also once the
  // retry list has been sent past it
  logic          [SME_MSHRS-1:0] mshr_held;
  logic                          inst_valid;
  sme_mshr_idx_t                 inst_pick;
  always_comb begin
    inst_valid = 1'b0;
    inst_pick  = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      if (mshr_mac[x] && !nonempty[x] && !mshr_held[x] &&
          (mshr_state[x] == SME_MSHR_ARRIVED || mshr_state[x] == SME_MSHR_FAILED)) begin
        inst_valid = 1'b1;
        inst_pick  = sme_mshr_idx_t'(x);
      end
    end
  end

  logic          t_valid;
  in_e           t_in;
  sme_mshr_idx_t t_mshr;
  logic          l_valid;
  in_e           l_in;
  sme_mshr_idx_t l_mshr;
  logic          d_valid;
  in_e           d_in;
  sme_mshr_idx_t d_mshr;

  // An install in T, L or D cannot be picked again before it has decided
  logic          inst_busy;
  assign inst_busy = (t_valid && t_in == IN_INSTALL && t_mshr == inst_pick) ||
      (l_valid && l_in == IN_INSTALL && l_mshr == inst_pick) ||
      (d_valid && d_in == IN_INSTALL && d_mshr == inst_pick);

  logic sel_install;
  logic sel_trk;
  assign sel_install = enable && inst_valid && !inst_busy;
  assign sel_trk = enable_trk && !sel_install && req_valid;
  assign req_ready = enable_trk && !sel_install;

  req_t p_req;
  assign p_req.write = req_write;
  assign p_req.line  = req_line;
  assign p_req.keyid = req_keyid;
  assign p_req.entry = req_entry;
  assign p_req.tag   = req_tag;

  // ---------------------------------------------------------------------------------
  // T: read the set

  req_t      t_req;
  sme_line_t t_line;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= sel_install || sel_trk;
    end
  end

  sme_line_t p_line;
  assign p_line = sel_install ? mshr_line[inst_pick] :
      geom.mac_base + ((p_req.line & geom.index_mask) >> 3);

  always_ff @(posedge clk) begin
    t_in   <= sel_install ? IN_INSTALL : IN_REQ;
    t_req  <= p_req;
    t_mshr <= inst_pick;
    t_line <= p_line;
  end

  // The row was read at the end of P, so it misses a new line of that clock
  logic  last_new;
  set_t  last_set;
  way_t  last_way;
  tagf_t last_tag;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_new <= 1'b0;
    end else begin
      last_new <= way_write && way_new;
    end
    last_set <= set;
    last_way <= way;
    last_tag <= tag_of(d_line);
  end

  ways_t t_ways;
  always_comb begin
    set_t s;
    s = set_of(t_line);
    t_ways.dirty = dirty[s];
    t_ways.rr = rr[s];
    for (int unsigned w = 0; w < WAYS; w++) begin
      t_ways.mask[w] = tag_mask[s][w];
    end
    t_ways.tag = row_read;
    if (last_new && last_set == s) t_ways.tag[last_way] = last_tag;
  end

  // ---------------------------------------------------------------------------------
  // L: compares

  req_t      l_req;
  sme_line_t l_line;
  ways_t     l_ways;
  ways_t     l_ways_now;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      l_valid <= 1'b0;
    end else begin
      l_valid <= t_valid;
    end
  end

  always_ff @(posedge clk) begin
    l_in   <= t_in;
    l_req  <= t_req;
    l_mshr <= t_mshr;
    l_line <= t_line;
    l_ways <= forward(t_ways, set_of(t_line));
  end

  assign look_line  = l_line;
  assign l_ways_now = forward(l_ways, set_of(l_line));

  req_t  d_req;
  ways_t d_ways;
  logic  d_way_hit;
  way_t  d_way;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= l_valid;
    end
  end

  // The compare sees this clock's decision, so a line that D installs or evicts now is
  // found or missed correctly one clock later. Only the way that D writes can change, so
  // every way is compared with L's own registers, and that way alone takes D's new tag
  // and mask. A line is in at most one way of its set, so the way is an OR of the hits.
  logic [WAYS-1:0] l_hit;
  way_t            l_hit_way;
  always_comb begin
    logic same_set;
    logic new_tag;
    same_set  = set == set_of(l_line);
    new_tag   = tag_of(d_line) == tag_of(l_line);
    l_hit_way = '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      logic written;
      logic tag_hit;
      logic mask_hit;
      written   = way_write && same_set && way == way_t'(w);
      tag_hit   = (written && way_new) ? new_tag : l_ways.tag[w] == tag_of(l_line);
      mask_hit  = written ? way_mask != '0 : l_ways.mask[w] != '0;
      l_hit[w]  = tag_hit && mask_hit;
      l_hit_way = l_hit_way | (way_t'(w) & {WAY_W{l_hit[w]}});
    end
  end

  always_ff @(posedge clk) begin
    d_in <= l_in;
    d_req <= l_req;
    d_mshr <= l_mshr;
    d_line <= l_line;
    d_ways <= l_ways_now;
    d_way_hit <= l_hit != '0;
    d_way <= l_hit_way;
  end

  // ---------------------------------------------------------------------------------
  // D: decide and access the data array

  logic      [2:0] slot;
  way_t            vic;
  logic            vic_dirty;
  sme_line_t       vic_line;
  assign set  = set_of(d_line);
  assign slot = 3'(d_req.line);

  // The MSHR and write-back entry that the previous decision took are not in this
  // lookup's hits yet. Their lines are compared with this line in the clock before,
  // while it is still in L, so the compare is not in front of the decision.
  logic          taken_mshr;
  sme_mshr_idx_t taken_mshr_idx;
  logic          taken_mshr_same;
  logic          taken_wb;
  sme_wb_idx_t   taken_wb_idx;
  logic          taken_wb_same;

  logic          fwd_mshr;
  logic          fwd_wb;
  logic          in_mshr;
  sme_mshr_idx_t mshr_idx;
  logic          in_wb;
  sme_wb_idx_t   wb_idx;
  sme_wb_state_e wb_now;
  logic          wb_unsent;
  assign fwd_mshr  = taken_mshr && taken_mshr_same;
  assign in_mshr   = mshr_hit || fwd_mshr;
  assign mshr_idx  = fwd_mshr ? taken_mshr_idx : mshr_hit_idx;
  assign fwd_wb    = taken_wb && taken_wb_same;
  assign wb_idx    = fwd_wb ? taken_wb_idx : wb_hit_idx;
  assign wb_now    = wb_state[wb_idx];
  assign wb_unsent = wb_now == SME_WB_FILLING || wb_now == SME_WB_SEND;

  // A B between the lookup and D takes the line off chip, so the request misses
  assign in_wb     = fwd_wb || (wb_hit && wb_now != SME_WB_FREE);

  // One MSHR read serves the install of D and the slot of a request that hits an MSHR. It
  // is an AND-OR of one-hot selects, which maps to half the cells of a mux tree.
  sme_mshr_idx_t mshr_read_idx;
  sme_data_t     mshr_line_read;
  assign mshr_read_idx = (d_in == IN_INSTALL) ? d_mshr : mshr_hit_idx;
  always_comb begin
    mshr_line_read = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      mshr_line_read = mshr_line_read |
          (mshr_data[x] & {SME_DATA_W{mshr_read_idx == SME_MSHR_W'(x)}});
    end
  end

  // Victim: a free way first, then round robin
  always_comb begin
    vic = d_ways.rr;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (d_ways.mask[w] == '0) vic = way_t'(w);
    end
    vic_dirty = (d_ways.mask[vic] != '0) && d_ways.dirty[vic];
  end
  assign vic_line = {d_ways.tag[vic], set};

  function automatic logic [LIST_W-1:0] wb_list(sme_wb_idx_t e);
    return LIST_W'(SME_MSHRS + int'(e) - SME_WB_BANK);
  endfunction

  localparam logic [LIST_W-1:0] RETRY = LIST_W'(SME_MSHRS + SME_WB_BANK);

  // A write-back entry is given out again only once its list has drained
  logic wb_ok;
  logic mshr_ok;
  assign wb_ok   = wb_room && !nonempty[wb_list(wb_new)];
  assign mshr_ok = mshr_room && mshr_pick_valid;

  // An install waits while a lookup of its line is behind it in T or L, because that
  // lookup found the MSHR and would miss it in D
  logic inst_clear;
  assign inst_clear = !nonempty[LIST_W'(d_mshr)] &&
      !(t_valid && t_in == IN_REQ && t_line == d_line) &&
      !(l_valid && l_in == IN_REQ && l_line == d_line);

  // Slots lost to poisoned MAC fills that failed re-encryption reads, one row per MAC line
  // of the page. The rekey unit reads a page's slots quickly, so a read can arrive after
  // the failed MSHR has been released. We fail it here instead of letting it fetch the
  // line again, and every lost slot is cleared when a write reaches it. Only one page is
  // re-encrypted at a time, and all of its slot reads are answered before the next page
  // starts, so a failure on another page replaces the record.
  localparam int unsigned PAGE_MACS = SME_PAGE_LINES / SME_MAC_SLOTS;
  localparam int unsigned ROW_W = $clog2(PAGE_MACS);

  typedef logic [SME_LINE_W-ROW_W-1:0] mac_page_t;

  typedef struct packed {
    mac_page_t                 page;
    logic [PAGE_MACS-1:0][7:0] slots;
  } lost_t;

  // The first failure of a MAC line marks its other seven slots, and every later failure
  // or landed write clears its own slot. A row that has been cleared out has answered all
  // of its reads, so a failure there starts it again.
  function automatic lost_t lost_step(lost_t now, logic failed, logic landed, sme_line_t line,
                                      logic [2:0] at);
    lost_t             next;
    logic  [ROW_W-1:0] r;
    logic              same;
    next = now;
    r    = line[ROW_W-1:0];
    same = now.page == line[SME_LINE_W-1:ROW_W];
    if (failed && !same) begin
      next.page     = line[SME_LINE_W-1:ROW_W];
      next.slots    = '0;
      next.slots[r] = ~(8'd1 << at);
    end else if (failed && now.slots[r] == '0) begin
      next.slots[r] = ~(8'd1 << at);
    end else if ((failed || landed) && same) begin
      next.slots[r][at] = 1'b0;
    end
    return next;
  endfunction

  lost_t                          lost;
  logic                           lost_hit;
  logic                           lost_valid;
  sme_line_t                      lost_line;
  logic      [               2:0] lost_slot;
  logic      [SME_MAC_SLOT_W-1:0] value;
  op_e                            op;
  logic                           rd;
  logic      [      SME_COLS-1:0] wr;
  sme_data_t                      wr_data;
  logic                           append;
  logic      [        LIST_W-1:0] append_list;

  assign lost_hit = lost.page == d_line[SME_LINE_W-1:ROW_W] &&
      lost.slots[d_line[ROW_W-1:0]][slot] && d_req.entry[ENTRY_W-1];
  assign value = {1'b0, d_req.keyid, d_req.tag};

  always_comb begin
    logic [7:0] install_mask;
    op = OP_NONE;
    rd = 1'b0;
    wr = '0;
    wr_data = {SME_COLS{value}};
    append = 1'b0;
    append_list = RETRY;
    way_write = 1'b0;
    way_new = 1'b0;
    way_mask = '0;
    way_dirty = 1'b0;
    way = d_way;
    wb_alloc = 1'b0;
    wb_write = 1'b0;
    alloc = 1'b0;
    alloc_move = 1'b0;
    mshr_write = 1'b0;
    release_mshr = 1'b0;
    install_mask = mshr_poison[d_mshr] ? mshr_mask[d_mshr] : '1;

    if (d_valid && d_in == IN_REQ) begin
      if (!d_req.write) begin
        if (d_way_hit && d_ways.mask[d_way][slot]) begin
          op = OP_RSP;
          rd = 1'b1;
        end else if (in_mshr && !fwd_mshr && mshr_mask[mshr_idx][slot]) begin
          op = OP_MSHR;
        end else if (lost_hit) begin
          // A partly valid line that kept its valid slots after the poisoned fill
          // must not move out for a second fetch either
          op = OP_FAIL;
        end else if (in_mshr && mshr_state[mshr_idx] == SME_MSHR_FAILED) begin
          op = OP_FAIL;
        end else if (in_mshr) begin
          append = 1'b1;
          append_list = LIST_W'(mshr_idx);
        end else if (d_way_hit && mshr_ok) begin
          // Partly valid line moves into an MSHR for its fill
          op = OP_MOVE;
          rd = 1'b1;
          way_write = 1'b1;
          alloc = 1'b1;
          alloc_move = 1'b1;
          append = 1'b1;
          append_list = LIST_W'(mshr_pick);
        end else if (d_way_hit) begin
          append = 1'b1;
        end else if (in_wb) begin
          append = 1'b1;
          append_list = wb_list(wb_idx);
        end else if (mshr_ok) begin
          alloc = 1'b1;
          append = 1'b1;
          append_list = LIST_W'(mshr_pick);
        end else begin
          append = 1'b1;
        end
      end else begin
        if (d_way_hit) begin
          wr[slot]  = 1'b1;
          way_write = 1'b1;
          way_mask  = d_ways.mask[d_way] | (8'd1 << slot);
          way_dirty = 1'b1;
        end else if (in_mshr) begin
          mshr_write = 1'b1;
        end else if (in_wb && wb_unsent) begin
          wb_write = 1'b1;
        end else if (in_wb) begin
          // Sent already: the write goes again with its own fields after the B
          append = 1'b1;
          append_list = wb_list(wb_idx);
        end else if (!vic_dirty || wb_ok) begin
          // Write-validate: the line starts with this slot alone
          way = vic;
          way_write = 1'b1;
          way_new = 1'b1;
          way_mask = 8'd1 << slot;
          way_dirty = 1'b1;
          wr[slot] = 1'b1;
          rd = vic_dirty;
          wb_alloc = vic_dirty;
          op = vic_dirty ? OP_VICTIM : OP_NONE;
        end else begin
          append = 1'b1;
        end
      end
    end

    if (d_valid && d_in == IN_INSTALL && inst_clear) begin
      if (install_mask == '0) begin
        release_mshr = 1'b1;
      end else if (!vic_dirty || wb_ok) begin
        way = vic;
        way_write = 1'b1;
        way_new = 1'b1;
        way_mask = install_mask;
        way_dirty = mshr_dirty[d_mshr];
        wr = '1;
        wr_data = mshr_line_read;
        rd = vic_dirty;
        wb_alloc = vic_dirty;
        op = vic_dirty ? OP_VICTIM : OP_NONE;
        release_mshr = 1'b1;
      end
    end
  end

  // Lost slot record, from the failures of D and of the list answers
  logic d_lost;
  logic d_landed;
  assign d_lost   = d_valid && d_in == IN_REQ && d_req.entry[ENTRY_W-1] && op == OP_FAIL;
  assign d_landed = d_valid && d_in == IN_REQ && d_req.write && (wr != '0 || mshr_write);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lost <= '0;
    end else begin
      lost <= lost_step(lost_step(lost, d_lost, d_landed, d_line, slot), lost_valid, 1'b0,
                        lost_line, lost_slot);
    end
  end

  assign alloc_idx = mshr_pick;
  assign alloc_line = d_line;
  assign alloc_mask = alloc_move ? d_ways.mask[d_way] : '0;
  assign alloc_dirty = alloc_move && d_ways.dirty[d_way];
  assign mshr_write_idx = mshr_idx;
  assign wb_write_idx = wb_idx;
  assign write_slot = slot;
  assign write_value = value;
  assign release_idx = d_mshr;
  assign wb_alloc_line = vic_line;
  assign wb_alloc_mask = d_ways.mask[vic];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      taken_mshr <= 1'b0;
      taken_wb   <= 1'b0;
    end else begin
      taken_mshr <= alloc;
      taken_wb   <= wb_alloc;
    end
  end

  always_ff @(posedge clk) begin
    taken_mshr_idx  <= mshr_pick;
    taken_mshr_same <= d_line == l_line;
    taken_wb_idx    <= wb_new;
    taken_wb_same   <= vic_line == l_line;
  end

  // Data array, every access in D
  sme_data_t rd_data;
  sme_mcache_lines #(
      .DEPTH(DEPTH)
  ) u_lines (
      .clk    (clk),
      .rd_en  (rd),
      .rd_addr(addr_of(set, way)),
      .rd_data(rd_data),
      .wr_en  (wr),
      .wr_addr(addr_of(set, way)),
      .wr_data(wr_data)
  );

  // Every write that merged is answered, so its client knows it was taken
  logic wrote;
  assign wrote = d_valid && d_in == IN_REQ && d_req.write && !append;

  // S: the data of a move or a victim, and the slot of a response
  op_e                                s_op;
  logic                               s_wrote;
  logic          [       ENTRY_W-1:0] s_entry;
  logic          [               2:0] s_slot;
  logic          [SME_MAC_SLOT_W-1:0] s_mshr_slot;
  sme_wb_idx_t                        s_wb;
  sme_mshr_idx_t                      s_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_op    <= OP_NONE;
      s_wrote <= 1'b0;
    end else begin
      s_op    <= op;
      s_wrote <= wrote;
    end
  end

  always_ff @(posedge clk) begin
    s_entry <= d_req.entry;
    s_slot <= slot;
    s_mshr_slot <= mshr_line_read[SME_MAC_SLOT_W*slot+:SME_MAC_SLOT_W];
    s_wb <= wb_new;
    s_mshr <= mshr_pick;
  end

  assign move = (s_op == OP_MOVE);
  assign move_idx = s_mshr;
  assign move_data = rd_data;
  assign wb_fill = (s_op == OP_VICTIM);
  assign wb_fill_idx = s_wb;
  assign wb_fill_data = rd_data;

  // R: responses from a register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= s_op == OP_RSP || s_op == OP_MSHR || s_op == OP_FAIL || s_wrote;
    end
  end

  always_ff @(posedge clk) begin
    rsp_entry <= s_entry;
    rsp_slot  <= (s_op == OP_MSHR) ? s_mshr_slot : rd_data[SME_MAC_SLOT_W*s_slot+:SME_MAC_SLOT_W];
    rsp_fail  <= s_op == OP_FAIL;
  end

  // ---------------------------------------------------------------------------------
  // Wait lists and their answers

  logic release_seen;
  logic room;
  logic room_last;
  logic ans_busy;
  assign room = mshr_ok && wb_ok;

  // Room that comes back without a release (a walk search that gave back its MSHRs)
  // must wake the retry list too
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      room_last <= 1'b0;
    end else begin
      room_last <= room;
    end
  end

  // A retried read can hit a line that a MAC write validated meanwhile, so the room its
  // release made stays unused and no further release may come. While room lasts and
  // requests still wait for it, we wake the retry list again every 64 clocks.
  localparam int unsigned ROOM_TICK_W = 6;
  logic [ROOM_TICK_W-1:0] room_wait;
  logic                   room_tick;
  assign room_tick = room_wait == '1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      room_wait <= '0;
    end else if (!room || !nonempty[RETRY] || release_any) begin
      room_wait <= '0;
    end else begin
      room_wait <= room_wait + 1'b1;
    end
  end

  assign release_seen = release_any || (room && !room_last) || room_tick;

  sme_mcache_bankm_ans #(
      .ENTRY_W(ENTRY_W)
  ) u_ans (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .append      (append),
      .append_list (append_list),
      .append_entry(d_req.entry),
      .append_slot (slot),
      .nonempty    (nonempty),
      .look_valid  (d_valid && d_in == IN_REQ),
      .look_entry  (d_req.entry),
      .mshr_held   (mshr_held),
      .mshr_state  (mshr_state),
      .mshr_mac    (mshr_mac),
      .mshr_line   (mshr_line),
      .mshr_data   (mshr_data),
      .mshr_mask   (mshr_mask),
      .wb_b        (wb_b),
      .wb_b_idx    (wb_b_idx),
      .release_any (release_seen),
      .ans_valid   (ans_valid),
      .ans_entry   (ans_entry),
      .ans_slot    (ans_slot),
      .ans_fail    (ans_fail),
      .ans_again   (ans_again),
      .lost_valid  (lost_valid),
      .lost_line   (lost_line),
      .lost_slot   (lost_slot),
      .busy        (ans_busy)
  );

  assign busy = t_valid || l_valid || d_valid || (s_op != OP_NONE) || s_wrote || rsp_valid ||
      ans_busy;

  // ---------------------------------------------------------------------------------
  // Tags

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        dirty[s] <= '0;
        rr[s] <= '0;
        for (int unsigned w = 0; w < WAYS; w++) begin
          tag_mask[s][w] <= '0;
        end
      end
    end else if (way_write) begin
      tag_mask[set][way] <= way_mask;
      dirty[set][way] <= way_dirty;
      if (way_new) rr[set] <= way + 1'b1;
    end
  end

  // A new line writes its whole row, from the set that D holds
  always_comb begin
    row_write = d_ways.tag;
    row_write[way] = tag_of(d_line);
  end

  sme_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(row_t))
  ) u_tags (
      .clk    (clk),
      .wr_en  (way_write && way_new),
      .wr_addr(set),
      .wr_data(row_write),
      .rd_en  (1'b1),
      .rd_addr(set_of(p_line)),
      .rd_data(row_read)
  );

endmodule
