// Counter-line prefetch of bank C. We keep the pages of the last few counter lookups, and
// a lookup that is the first use of its line and whose page P - 1 is in the table marks
// a stream, so the counter lines of pages P + 1 to P + DEPTH are offered to P as
// prefetch passes. A pass waits behind every other kind, but at most AGE_LIMIT passes.
module sme_mcache_bankc_pf
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned DEPTH     = 2,
    parameter  int unsigned PAGES     = 4,
    parameter  int unsigned AGE_LIMIT = 16,
    localparam int unsigned CNT_W     = $clog2(SME_MSHRS + 1),
    localparam int unsigned AGE_W     = $clog2(AGE_LIMIT + 1)
) (
    input logic       clk,
    input logic       rst_n,
    input logic       clear,
    input logic       allow,
    input sme_level_t levels,
    input sme_page_t  last_page,

    // Counter lookups decided in D
    input logic      look_valid,
    input sme_page_t look_page,
    input logic      look_first,

    // Prefetch pass offered to P
    output logic      pf_valid,
    output logic      pf_urgent,
    output sme_page_t pf_page,
    input  logic      pf_taken,
    input  logic      pass_taken,

    // Room for a prefetch miss in D
    input  logic                 alloc,
    input  logic [    CNT_W-1:0] mshr_avail,
    input  logic [SME_WALKS-1:0] walk_busy,
    output logic                 pf_room
);

  localparam int unsigned SLOT_W = $clog2(PAGES);

  // One clock's takes that the registered count has not seen: bank C's own allocation of
  // the clock before, which D excludes on its own, and one MAC miss in each of two clocks.
  localparam int unsigned MAC_TAKES = 2;

  // Free MSHRs that must stay after a prefetch: the walk reserve and one more full chain
  localparam int unsigned KEEP = SME_MSHRS_WALK + SME_CHAIN;

  // ---------------------------------------------------------------------------------
  // Lookups of D, registered

  logic      seen_valid;
  sme_page_t seen_page;
  logic      seen_first;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      seen_valid <= 1'b0;
      seen_first <= 1'b0;
    end else begin
      seen_valid <= look_valid;
      seen_first <= look_valid && look_first;
    end
    seen_page <= look_page;
  end

  // ---------------------------------------------------------------------------------
  // Page table

  sme_page_t              page_table [PAGES];
  logic      [ PAGES-1:0] page_used;
  logic      [SLOT_W-1:0] page_next;
  logic      [ PAGES-1:0] match_self;
  logic      [ PAGES-1:0] match_prev;
  logic                   stream;

  always_comb begin
    for (int unsigned k = 0; k < PAGES; k++) begin
      match_self[k] = page_used[k] && page_table[k] == seen_page;
      match_prev[k] = page_used[k] && page_table[k] + 1'b1 == seen_page;
    end
  end
  assign stream = seen_first && match_prev != '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      page_used <= '0;
      page_next <= '0;
    end else if (seen_valid && match_self == '0) begin
      page_used[page_next] <= 1'b1;
      page_next <= page_next + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seen_valid && match_self == '0) page_table[page_next] <= seen_page;
  end

  // ---------------------------------------------------------------------------------
  // Pages to prefetch. A new stream mark keeps the next page if it lies in the new range,
  // so a running stream costs one pass per page.

  logic      active;
  sme_page_t pf_end;
  sme_page_t range_first;
  sme_page_t range_last;
  logic      keep_next;

  assign range_first = seen_page + 1'b1;
  assign range_last  = seen_page + SME_PAGE_W'(DEPTH);
  assign keep_next   = active && pf_page >= range_first && pf_page <= range_last;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      active <= 1'b0;
    end else if (!allow) begin
      active <= 1'b0;
    end else if (stream && seen_page < last_page) begin
      active <= 1'b1;
    end else if (pf_taken && (pf_page == pf_end || pf_page == last_page)) begin
      active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (stream && !keep_next) begin
      pf_page <= range_first;
    end else if (pf_taken) begin
      pf_page <= pf_page + 1'b1;
    end
    if (stream) pf_end <= range_last;
  end

  assign pf_valid = active;

  // Passes of other kinds taken while a prefetch waits
  logic [AGE_W-1:0] age;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      age <= '0;
    end else if (!active || pf_taken) begin
      age <= '0;
    end else if (pass_taken && age != AGE_W'(AGE_LIMIT)) begin
      age <= age + 1'b1;
    end
  end
  assign pf_urgent = age == AGE_W'(AGE_LIMIT);

  // ---------------------------------------------------------------------------------
  // Room, from registered counts

  logic [CNT_W:0] need;
  logic [    2:0] walks_free;
  logic           room_q;
  logic           alloc_q;
  logic           allow_q;

  assign need = (CNT_W + 1)'(levels) + (CNT_W + 1)'(1 + KEEP + MAC_TAKES);

  always_comb begin
    walks_free = '0;
    for (int unsigned w = 0; w < SME_DEMAND_WALKS; w++) begin
      walks_free = walks_free + 3'(!walk_busy[w]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      room_q  <= 1'b0;
      alloc_q <= 1'b0;
      allow_q <= 1'b0;
    end else begin
      room_q  <= {1'b0, mshr_avail} >= need && walks_free >= 3'd2;
      alloc_q <= alloc;
      allow_q <= allow;
    end
  end

  assign pf_room = room_q && !alloc_q && allow_q && allow;

endmodule
