// Ancestor searches and the climbing bump of bank C. A first miss takes a walk slot,
// whose entry here holds the page, the next level to look up and the counter line's
// MSHR, and the search passes one level per lookup until D grants the walk. An eviction
// walk's parent bump climbs the same way, one at a time. Node lines that a decision
// brings on chip restart every search that has already passed them as off chip.
module sme_mcache_bankc_search
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input sme_level_t levels,
    input logic       progress,

    // Picks of P
    output logic                            search_valid,
    output logic           [SME_WALK_W-1:0] search_pick,
    output sme_page_t                       search_page,
    output sme_level_t                      search_level,
    input  logic                            sel_search,
    input  logic                            sel_bump,
    input  logic                            sel_bs,
    input  sme_evict_idx_t                  bump_walk,
    input  sme_level_t                      bump_level,
    input  sme_page_t                       bump_page,

    // Decision of D
    input  logic          [SME_WALK_W-1:0] d_walk,
    input  sme_page_t                      d_page,
    input  sme_level_t                     d_level,
    output logic                           d_clean,
    output sme_mshr_idx_t                  d_walk_mshr,
    input  logic                           first_miss,
    input  sme_mshr_idx_t                  first_mshr,
    input  logic                           ws_start,
    input  logic                           ws_next,
    input  logic                           ws_wait,
    input  logic                           ws_retry,
    input  logic                           ws_restart,
    input  logic                           bs_next,
    input  logic                           bs_again,
    input  logic                           bs_done,
    input  logic                           alloc,
    input  logic          [ SME_CHAIN-1:0] evb_alloc,
    input  sme_level_t                     anchor_level,

    // Walk slots, reservations and the bump in flight
    output logic                           walk_free,
    input  logic           [SME_WALKS-1:0] walk_done,
    output logic           [SME_WALKS-1:0] walk_busy,
    output logic           [    CNT_W-1:0] reserved,
    output logic                           event_valid,
    output logic                           bs_probe,
    output logic                           bs_busy,
    output sme_page_t                      bs_page,
    output sme_level_t                     bs_level,
    output logic           [SME_CHAIN-1:0] bs_claim,
    output sme_evict_idx_t                 bs_walk
);

  typedef enum logic [1:0] {
    WS_IDLE   = 2'd0,
    WS_PROBE  = 2'd1,
    WS_FLIGHT = 2'd2,
    WS_WAIT   = 2'd3
  } search_e;

  search_e                       ws_state [SME_WALKS];
  sme_page_t                     ws_page  [SME_WALKS];
  sme_level_t                    ws_level [SME_WALKS];
  sme_mshr_idx_t                 ws_mshr  [SME_WALKS];
  logic          [SME_WALKS-1:0] ws_clean;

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

  assign search_page  = ws_page[search_pick];
  assign search_level = ws_level[search_pick];
  assign d_clean      = ws_clean[d_walk];
  assign d_walk_mshr  = ws_mshr[d_walk];

  // Free walk slot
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

  sme_page_t  event_page;
  sme_level_t event_low;
  sme_level_t event_high;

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
      if (first_miss) reserved <= reserved + CNT_W'(levels);
      if (ws_start) reserved <= reserved - CNT_W'(levels);

      if (sel_bump) begin
        bs_busy  <= 1'b1;
        bs_claim <= '0;
      end
      if (sel_bs) bs_probe <= 1'b0;
      if (bs_next || bs_again) bs_probe <= 1'b1;
      if (bs_next) bs_claim[d_level] <= 1'b1;
      if (bs_done) bs_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (first_miss) begin
      ws_page[walk_new] <= d_page;
      ws_mshr[walk_new] <= first_mshr;
    end
    if (sel_bump) begin
      bs_page  <= bump_page;
      bs_level <= bump_level + 1'b1;
      bs_walk  <= bump_walk;
    end
    if (bs_next) bs_level <= d_level + 1'b1;
  end

endmodule
