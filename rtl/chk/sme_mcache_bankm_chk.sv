// Assertions bound into sme_mcache_bankm
module sme_mcache_bankm_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned REQ_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                       sel_trk,
    input logic                       sel_pend,
    input logic      [SME_PEND_W-1:0] pend_pick,
    input logic                       d_valid,
    input logic      [           1:0] d_in,
    input logic      [     REQ_W-1:0] d_req,
    input logic                       d_pend,
    input logic      [SME_PEND_W-1:0] d_pend_idx,
    input logic      [  SME_COLS-1:0] wr,
    input logic                       mshr_write,
    input logic                       pend_write,
    input logic      [SME_PEND_W-1:0] pend_write_slot,
    input logic      [  SME_PEND-1:0] pend_valid,
    input logic      [     REQ_W-1:0] pend_held      [SME_PEND],
    input sme_line_t                  d_line,
    input logic      [           2:0] slot,
    input logic                       rekey_req,
    input logic                       answered,
    input logic                       read_failed,
    input logic                       alloc
);

  localparam int unsigned STAMP_W = 40;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Arrival stamps of tracker requests, carried through T, L, D and the pending table
  logic [STAMP_W-1:0] arrivals;
  logic [STAMP_W-1:0] t_stamp;
  logic [STAMP_W-1:0] l_stamp;
  logic [STAMP_W-1:0] d_stamp;
  logic [STAMP_W-1:0] slot_stamp[SME_PEND];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      arrivals <= '0;
    end else begin
      arrivals <= arrivals + STAMP_W'(sel_trk);
    end
  end

  always_ff @(posedge clk) begin
    t_stamp <= sel_pend ? slot_stamp[pend_pick] : arrivals;
    l_stamp <= t_stamp;
    d_stamp <= l_stamp;
    if (pend_write) slot_stamp[pend_write_slot] <= d_stamp;
  end

  // A MAC write reaches a way or an MSHR only when no older write of its data line is
  // parked, so the slot ends with the youngest tag
  logic                d_write;
  logic [SME_PEND-1:0] older_held;
  assign d_write = d_valid && d_in == 2'd0 && d_req[REQ_W-1] && (wr != '0 || mshr_write);
  always_comb begin
    for (int unsigned p = 0; p < SME_PEND; p++) begin
      older_held[p] = pend_valid[p] && pend_held[p][REQ_W-1] &&
          pend_held[p][REQ_W-2-:SME_LINE_W] == d_req[REQ_W-2-:SME_LINE_W] &&
          !(d_pend && d_pend_idx == SME_PEND_W'(p)) && slot_stamp[p] < d_stamp;
    end
  end

  a_mac_write_order :
  assert property (d_write |-> older_held == '0);

  // Slots that must keep failing for re-encryption reads after a poisoned MAC fill, for
  // every MAC line of the page. A MAC line's first failure marks all its slots, and each
  // slot is cleared by its own answer or by a write that lands in it.
  localparam int unsigned PAGE_MACS = SME_PAGE_LINES / SME_MAC_SLOTS;
  localparam int unsigned ROW_W = $clog2(PAGE_MACS);

  logic [SME_LINE_W-ROW_W-1:0]      owed_page;
  logic [       PAGE_MACS-1:0][7:0] owed;
  logic [           ROW_W-1:0]      row;
  logic                             same_page;
  logic                             rekey_read;
  logic                             rekey_failed;
  logic                             landed;
  logic                             touched;
  logic [       PAGE_MACS-1:0][7:0] owed_next;

  assign row = d_line[ROW_W-1:0];
  assign same_page = owed_page == d_line[SME_LINE_W-1:ROW_W];
  assign rekey_read = d_valid && rekey_req && !d_req[REQ_W-1];
  assign rekey_failed = rekey_read && read_failed;
  assign landed = d_write && same_page;
  assign touched = rekey_failed || landed || (rekey_read && answered && same_page);

  always_comb begin
    owed_next = same_page ? owed : '0;
    if (rekey_failed && owed_next[row] == '0) owed_next[row] = '1;
    if ((rekey_read && answered) || landed) owed_next[row][slot] = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owed_page <= '0;
      owed      <= '0;
    end else if (touched) begin
      owed_page <= d_line[SME_LINE_W-1:ROW_W];
      owed      <= owed_next;
    end
  end

  // A re-encryption read of such a slot never fetches its MAC line again
  a_lost_no_fetch :
  assert property (rekey_read && same_page && owed[row][slot] |-> !alloc);

endmodule

bind sme_mcache_bankm sme_mcache_bankm_chk #(
    .REQ_W(REQ_W)
) u_bankm_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .clear          (clear),
    .sel_trk        (sel_trk),
    .sel_pend       (sel_pend),
    .pend_pick      (pend_pick),
    .d_valid        (d_valid),
    .d_in           (d_in),
    .d_req          (d_req),
    .d_pend         (d_pend),
    .d_pend_idx     (d_pend_idx),
    .wr             (wr),
    .mshr_write     (mshr_write),
    .pend_write     (pend_write),
    .pend_write_slot(pend_write_slot),
    .pend_valid     (pend_valid),
    .pend_held      (pend_held),
    .d_line         (d_line),
    .slot           (slot),
    .rekey_req      (d_req.entry[ENTRY_W-1]),
    .answered       (op == OP_RSP || op == OP_MSHR || op == OP_FAIL),
    .read_failed    (op == OP_FAIL),
    .alloc          (alloc)
);
