// Bank M of the metadata cache: MAC lines, write-validate with a valid mask per slot.
// An operation is picked in P, reads its set in T, compares in L, and decides and
// reaches the data array in D. The set read in T takes the writes of later decisions on
// its way to D, and D retries an operation whose line the previous decision moved,
// because its hits are one clock old.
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
    localparam int unsigned REQ_W   = 1 + SME_LINE_W + SME_KEYID_W + ENTRY_W + SME_TAG_W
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
    input logic      progress,

    // Tracker MAC requests and responses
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

    // Pending table
    input  logic                           pend_pick_valid,
    input  logic          [SME_PEND_W-1:0] pend_pick,
    input  logic          [     REQ_W-1:0] pend_pick_req,
    input  logic                           pend_pick_fail,
    output logic                           pend_pick_take,
    input  logic          [  SME_PEND_W:0] pend_free_count,
    input  logic          [  SME_PEND-1:0] pend_valid,
    input  logic          [     REQ_W-1:0] pend_held      [SME_PEND],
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
    input  logic                            wb_room,
    input  sme_wb_idx_t                     wb_new,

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
    output logic          [               2:0] mshr_write_slot,
    output logic          [SME_MAC_SLOT_W-1:0] mshr_write_value,
    output logic                               release_mshr,
    output sme_mshr_idx_t                      release_idx,
    output logic                               wb_alloc,
    output sme_line_t                          wb_alloc_line,
    output logic          [               7:0] wb_alloc_mask,
    output logic                               wb_fill,
    output sme_wb_idx_t                        wb_fill_idx,
    output sme_data_t                          wb_fill_data,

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

  typedef enum logic [1:0] {
    IN_REQ     = 2'd0,
    IN_FAIL    = 2'd1,
    IN_INSTALL = 2'd2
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
  // P: MSHR installs first, then waiting requests, then the tracker

  logic          inst_valid;
  sme_mshr_idx_t inst_pick;
  always_comb begin
    inst_valid = 1'b0;
    inst_pick  = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      if (mshr_mac[x] && (mshr_state[x] == SME_MSHR_ARRIVED || mshr_state[x] == SME_MSHR_FAILED))
      begin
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

  // An install in T, L or D cannot be picked again before its MSHR is free
  logic          inst_busy;
  assign inst_busy = (t_valid && t_in == IN_INSTALL && t_mshr == inst_pick) ||
      (l_valid && l_in == IN_INSTALL && l_mshr == inst_pick) ||
      (d_valid && d_in == IN_INSTALL && d_mshr == inst_pick);

  logic sel_install;
  logic sel_pend;
  logic sel_trk;
  logic pend_room;
  assign pend_room = pend_free_count >= (SME_PEND_W + 1)'(4);
  always_comb begin
    sel_install = enable && inst_valid && !inst_busy;
    sel_pend = enable && !sel_install && pend_pick_valid;
    sel_trk = enable_trk && !sel_install && !pend_pick_valid && req_valid && pend_room;
  end
  assign req_ready = enable_trk && !sel_install && !pend_pick_valid && pend_room;
  assign pend_pick_take = sel_pend;

  req_t p_req;
  always_comb begin
    if (sel_pend) begin
      p_req = req_t'(pend_pick_req);
    end else begin
      p_req.write = req_write;
      p_req.line  = req_line;
      p_req.keyid = req_keyid;
      p_req.entry = req_entry;
      p_req.tag   = req_tag;
    end
  end

  // ---------------------------------------------------------------------------------
  // T: read the set

  req_t                       t_req;
  logic                       t_pend;
  logic      [SME_PEND_W-1:0] t_pend_idx;
  sme_line_t                  t_line;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      t_valid <= 1'b0;
    end else begin
      t_valid <= sel_install || sel_pend || sel_trk;
    end
  end

  sme_line_t p_line;
  assign p_line = sel_install ? mshr_line[inst_pick] :
      geom.mac_base + ((p_req.line & geom.index_mask) >> 3);

  always_ff @(posedge clk) begin
    t_in <= sel_install ? IN_INSTALL : (sel_pend && pend_pick_fail) ? IN_FAIL : IN_REQ;
    t_req <= p_req;
    t_pend <= sel_pend;
    t_pend_idx <= pend_pick;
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

  req_t                       l_req;
  logic                       l_pend;
  logic      [SME_PEND_W-1:0] l_pend_idx;
  sme_line_t                  l_line;
  ways_t                      l_ways;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      l_valid <= 1'b0;
    end else begin
      l_valid <= t_valid;
    end
  end

  always_ff @(posedge clk) begin
    l_in <= t_in;
    l_req <= t_req;
    l_pend <= t_pend;
    l_pend_idx <= t_pend_idx;
    l_mshr <= t_mshr;
    l_line <= t_line;
    l_ways <= forward(t_ways, set_of(t_line));
  end

  assign look_line = l_line;

  req_t                   d_req;
  logic                   d_pend;
  logic  [SME_PEND_W-1:0] d_pend_idx;
  ways_t                  d_ways;
  logic                   d_way_hit;
  way_t                   d_way;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      d_valid <= 1'b0;
    end else begin
      d_valid <= l_valid;
    end
  end

  // Pending entries older than each entry. A request parked from the tracker is younger
  // than every entry already in the table, and a re-parked one keeps its row.
  logic [SME_PEND-1:0] older  [SME_PEND];

  // MAC writes of the same data line parked in the pending table. A read waits for any of
  // them, a write only for older ones, so that writes of one line reach the slot in age order.
  logic [SME_PEND-1:0] l_held;
  always_comb begin
    for (int unsigned p = 0; p < SME_PEND; p++) begin
      l_held[p] = pend_valid[p] && pend_held[p][REQ_W-1] &&
          pend_held[p][REQ_W-2-:SME_LINE_W] == l_req.line;
      if (l_req.write && l_pend && !older[l_pend_idx][p]) l_held[p] = 1'b0;
    end
  end

  logic                  d_held;
  logic [SME_PEND_W-1:0] d_held_slot;
  always_ff @(posedge clk) begin
    d_held <= l_held != '0;
    d_held_slot <= '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (l_held[p]) d_held_slot <= SME_PEND_W'(p);
    end
  end

  always_ff @(posedge clk) begin
    d_in <= l_in;
    d_req <= l_req;
    d_pend <= l_pend;
    d_pend_idx <= l_pend_idx;
    d_mshr <= l_mshr;
    d_line <= l_line;
    d_ways <= forward(l_ways, set_of(l_line));
    d_way_hit <= 1'b0;
    d_way <= '0;
    for (int unsigned w = 0; w < WAYS; w++) begin
      if (l_ways.mask[w] != '0 && l_ways.tag[w] == tag_of(l_line)) begin
        d_way_hit <= 1'b1;
        d_way <= way_t'(w);
      end
    end
  end

  // ---------------------------------------------------------------------------------
  // D: decide and access the data array

  logic      [2:0] slot;
  way_t            vic;
  logic            vic_dirty;
  sme_line_t       vic_line;
  assign set  = set_of(d_line);
  assign slot = 3'(d_req.line);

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

  // Lines that the previous decision moved
  logic      moved_valid;
  sme_line_t moved_line;
  logic      moved_victim;
  sme_line_t victim_line;
  logic      d_stale;
  assign d_stale = (moved_valid && moved_line == d_line) ||
      (moved_victim && victim_line == d_line) ||
      (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FREE);

  logic mshr_ok;
  assign mshr_ok = mshr_room && mshr_pick_valid;

  // A write that the previous decision parked is not in the hits of L yet
  logic                       parked_valid;
  sme_line_t                  parked_line;
  logic      [SME_PEND_W-1:0] parked_slot;
  logic                       held;
  logic      [SME_PEND_W-1:0] held_slot;
  always_comb begin
    held = d_held && pend_valid[d_held_slot];
    held_slot = d_held_slot;
    if (parked_valid && parked_line == d_req.line &&
        !(d_req.write && d_pend && !older[d_pend_idx][parked_slot])) begin
      held = 1'b1;
      held_slot = parked_slot;
    end
  end

  // Slots lost to poisoned MAC fills that failed re-encryption reads, one row per MAC line
  // of the page. The rekey unit reads a page's slots faster than the pending table takes
  // them, so a read can arrive after the failed MSHR has been released. We fail it here
  // instead of letting it fetch the line again, and every lost slot is cleared when a
  // write reaches it. Only one page is re-encrypted at a time, and all of its slot reads
  // are answered before the next page starts, so a failure on another page replaces the
  // record.
  localparam int unsigned PAGE_MACS = SME_PAGE_LINES / SME_MAC_SLOTS;
  localparam int unsigned ROW_W = $clog2(PAGE_MACS);

  typedef logic [SME_LINE_W-ROW_W-1:0] mac_page_t;

  mac_page_t                      lost_page;
  logic      [PAGE_MACS-1:0][7:0] lost_slots;
  logic      [    ROW_W-1:0]      row;
  logic                           lost_page_hit;
  logic                           lost_hit;
  logic                           rekey_fail;
  assign row = d_line[ROW_W-1:0];
  assign lost_page_hit = lost_page == d_line[SME_LINE_W-1:ROW_W];
  assign lost_hit = lost_page_hit && lost_slots[row][slot] && d_req.entry[ENTRY_W-1];
  logic      [SME_MAC_SLOT_W-1:0] value;
  op_e                            op;
  logic                           rd;
  logic      [      SME_COLS-1:0] wr;
  sme_data_t                      wr_data;

  assign value = {1'b0, d_req.keyid, d_req.tag};

  always_comb begin
    logic [7:0] install_mask;
    op = OP_NONE;
    rd = 1'b0;
    wr = '0;
    wr_data = {SME_COLS{value}};
    pend_write = 1'b0;
    pend_write_slot = d_pend ? d_pend_idx : pend_new_slot;
    pend_write_kind = SME_WAIT_RETRY;
    pend_write_idx = '0;
    pend_write_go = 1'b0;
    pend_free = 1'b0;
    way_write = 1'b0;
    way_new = 1'b0;
    way_mask = '0;
    way_dirty = 1'b0;
    way = d_way;
    wb_alloc = 1'b0;
    alloc = 1'b0;
    alloc_move = 1'b0;
    mshr_write = 1'b0;
    release_mshr = 1'b0;
    install_mask = mshr_poison[d_mshr] ? mshr_mask[d_mshr] : '1;

    if (d_valid) begin
      case (d_in)
        IN_FAIL: begin
          op = OP_FAIL;
        end

        IN_REQ: begin
          if (d_stale) begin
            // Hits from before the last decision, look up again at once
            pend_write = 1'b1;
            pend_write_go = 1'b1;
          end else if (!d_req.write) begin
            if (held) begin
              // The parked write holds this slot's newest tag, which no way, MSHR or
              // fill has yet, so the read waits until that write has left the table
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_PEND;
              pend_write_idx = sme_mshr_idx_t'(held_slot);
            end else if (d_way_hit && d_ways.mask[d_way][slot]) begin
              op = OP_RSP;
              rd = 1'b1;
              pend_free = d_pend;
            end else if (mshr_hit && mshr_mask[mshr_hit_idx][slot]) begin
              op = OP_MSHR;
              pend_free = d_pend;
            end else if (lost_hit) begin
              // A partly valid line that kept its valid slots after the poisoned fill
              // must not move out for a second fetch either
              op = OP_FAIL;
              pend_free = d_pend;
            end else if (d_way_hit && mshr_ok) begin
              // Partly valid line moves into an MSHR for its fill
              op = OP_MOVE;
              rd = 1'b1;
              way_write = 1'b1;
              alloc = 1'b1;
              alloc_move = 1'b1;
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_MSHR;
              pend_write_idx = mshr_pick;
            end else if (d_way_hit) begin
              pend_write = 1'b1;
              pend_write_go = progress;
            end else if (mshr_hit && mshr_state[mshr_hit_idx] == SME_MSHR_FAILED) begin
              op = OP_FAIL;
              pend_free = d_pend;
            end else if (mshr_hit) begin
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_MSHR;
              pend_write_idx = mshr_hit_idx;
            end else if (wb_hit) begin
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_WB;
              pend_write_idx = sme_mshr_idx_t'(wb_hit_idx);
            end else if (mshr_ok) begin
              alloc = 1'b1;
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_MSHR;
              pend_write_idx = mshr_pick;
            end else begin
              pend_write = 1'b1;
              pend_write_go = progress;
            end
          end else begin
            if (held) begin
              // An older write of this slot is parked, and it must not land after us
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_PEND;
              pend_write_idx = sme_mshr_idx_t'(held_slot);
            end else if (d_way_hit) begin
              wr[slot]  = 1'b1;
              way_write = 1'b1;
              way_mask  = d_ways.mask[d_way] | (8'd1 << slot);
              way_dirty = 1'b1;
              pend_free = d_pend;
            end else if (mshr_hit) begin
              mshr_write = 1'b1;
              pend_free  = d_pend;
            end else if (wb_hit) begin
              pend_write = 1'b1;
              pend_write_kind = SME_WAIT_WB;
              pend_write_idx = sme_mshr_idx_t'(wb_hit_idx);
            end else if (!vic_dirty || wb_room) begin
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
              pend_free = d_pend;
            end else begin
              pend_write = 1'b1;
              pend_write_go = progress;
            end
          end
        end

        IN_INSTALL: begin
          if (install_mask == '0) begin
            release_mshr = 1'b1;
          end else if (!vic_dirty || wb_room) begin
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

        default: ;
      endcase
    end
  end

  // Lost slot record
  assign rekey_fail = d_valid && d_in != IN_INSTALL && d_req.entry[ENTRY_W-1] &&
      (d_in == IN_FAIL || op == OP_FAIL);

  // The first failure of a MAC line marks its other seven slots, and every later failure
  // or landed write clears its own slot. A row that has been cleared out has answered all
  // of its reads, so a failure there starts it again.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      lost_page  <= '0;
      lost_slots <= '0;
    end else if (rekey_fail && !lost_page_hit) begin
      lost_page       <= d_line[SME_LINE_W-1:ROW_W];
      lost_slots      <= '0;
      lost_slots[row] <= ~(8'd1 << slot);
    end else if (rekey_fail && lost_slots[row] == '0) begin
      lost_slots[row] <= ~(8'd1 << slot);
    end else if (rekey_fail) begin
      lost_slots[row][slot] <= 1'b0;
    end else if (d_valid && d_in == IN_REQ && d_req.write && lost_page_hit &&
                 (wr != '0 || mshr_write)) begin
      lost_slots[row][slot] <= 1'b0;
    end
  end

  assign pend_write_req = REQ_W'(d_req);
  assign pend_free_slot = d_pend_idx;
  assign pend_own = d_pend;
  assign alloc_idx = mshr_pick;
  assign alloc_line = d_line;
  assign alloc_mask = alloc_move ? d_ways.mask[d_way] : '0;
  assign alloc_dirty = alloc_move && d_ways.dirty[d_way];
  assign mshr_write_idx = mshr_hit_idx;
  assign mshr_write_slot = slot;
  assign mshr_write_value = value;
  assign release_idx = d_mshr;
  assign wb_alloc_line = vic_line;
  assign wb_alloc_mask = d_ways.mask[vic];

  // Moved lines and parked writes for the next decision
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      moved_valid  <= 1'b0;
      moved_victim <= 1'b0;
      parked_valid <= 1'b0;
    end else begin
      moved_valid  <= alloc || way_new || release_mshr;
      moved_victim <= way_new && d_ways.mask[vic] != '0;
      parked_valid <= pend_write && d_in == IN_REQ && d_req.write;
    end
  end

  always_ff @(posedge clk) begin
    moved_line  <= d_line;
    victim_line <= vic_line;
    parked_line <= d_req.line;
    parked_slot <= pend_write_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned p = 0; p < SME_PEND; p++) begin
        older[p] <= '0;
      end
    end else if (pend_write && !d_pend) begin
      for (int unsigned p = 0; p < SME_PEND; p++) begin
        older[p][pend_write_slot] <= 1'b0;
      end
      older[pend_write_slot] <= pend_valid & ~(SME_PEND'(1) << pend_write_slot);
    end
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

  // S: responses and the data of a move or a victim
  op_e                                s_op;
  logic          [       ENTRY_W-1:0] s_entry;
  logic          [               2:0] s_slot;
  logic          [SME_MAC_SLOT_W-1:0] s_mshr_slot;
  sme_wb_idx_t                        s_wb;
  sme_mshr_idx_t                      s_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s_op <= OP_NONE;
    end else begin
      s_op <= op;
    end
  end

  always_ff @(posedge clk) begin
    s_entry <= d_req.entry;
    s_slot <= slot;
    s_mshr_slot <= mshr_line_read[SME_MAC_SLOT_W*slot+:SME_MAC_SLOT_W];
    s_wb <= wb_new;
    s_mshr <= mshr_pick;
  end

  assign rsp_valid = (s_op == OP_RSP) || (s_op == OP_MSHR) || (s_op == OP_FAIL);
  assign rsp_entry = s_entry;
  assign rsp_slot = (s_op == OP_MSHR) ? s_mshr_slot : rd_data[SME_MAC_SLOT_W*s_slot+:SME_MAC_SLOT_W];
  assign rsp_fail = (s_op == OP_FAIL);

  assign move = (s_op == OP_MOVE);
  assign move_idx = s_mshr;
  assign move_data = rd_data;
  assign wb_fill = (s_op == OP_VICTIM);
  assign wb_fill_idx = s_wb;
  assign wb_fill_data = rd_data;

  assign busy = t_valid || l_valid || d_valid || (s_op != OP_NONE);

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
