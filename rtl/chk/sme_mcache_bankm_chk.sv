// Assertions bound into sme_mcache_bankm
module sme_mcache_bankm_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned ENTRY_W = 7,
    parameter int unsigned LIST_W  = 6
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                          d_valid,
    input logic                          d_request,
    input logic                          d_write,
    input logic            [ENTRY_W-1:0] d_entry,
    input sme_line_t                     d_line,
    input logic            [        2:0] slot,
    input logic                          mshr_hit,
    input sme_mshr_state_e               mshr_hit_state,
    input logic                          append,
    input logic            [ LIST_W-1:0] append_list,
    input sme_wb_state_e                 wb_now,
    input logic                          wb_write,
    input logic                          wb_unsent,
    input logic                          release_mshr,
    input logic                          inst_clear,
    input logic                          alloc,
    input logic                          answered,
    input logic                          read_failed,
    input logic                          landed,
    input logic                          pop,
    input logic            [ENTRY_W-1:0] pop_entry,
    input logic                          lost_valid,
    input sme_line_t                     lost_line,
    input logic            [        2:0] lost_slot,
    input sme_wb_state_e                 wb_state      [SME_WB]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A write never waits on an MSHR, because its client may free and reuse its entry once
  // the write is taken. It waits only on a sent write-back entry or for room.
  a_write_no_mshr_list :
  assert property (append && d_write |-> append_list >= LIST_W'(SME_MSHRS));
  a_write_list_sent :
  assert property (append && d_write && append_list >= LIST_W'(SME_MSHRS) &&
                   append_list < LIST_W'(SME_MSHRS + SME_WB_BANK) |-> wb_now == SME_WB_SENT);
  a_wb_write_unsent :
  assert property (wb_write |-> wb_unsent);

  // An MSHR is freed only with its list empty and no lookup of its line behind it, and
  // a lookup that found an MSHR still finds it in D
  a_install_clear :
  assert property (release_mshr |-> inst_clear);
  a_mshr_hit_live :
  assert property (d_valid && d_request && mshr_hit |-> mshr_hit_state != SME_MSHR_FREE);

  // MAC lines have no eviction walk, so bank M entries never get stuck
  for (genvar e = SME_WB_BANK; e < SME_WB; e++) begin : g_wb
    a_wb_no_walk :
    assert property (wb_state[e] != SME_WB_NEEDWALK && wb_state[e] != SME_WB_WALKING &&
                     wb_state[e] != SME_WB_STUCK);
  end

  // Every client entry is on at most one list, and only a waiting entry is popped
  logic [(1<<ENTRY_W)-1:0] waiting;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waiting <= '0;
    end else begin
      if (pop) waiting[pop_entry] <= 1'b0;
      if (append) waiting[d_entry] <= 1'b1;
    end
  end

  a_append_once :
  assert property (append |-> !waiting[d_entry] || (pop && pop_entry == d_entry));
  a_pop_waiting :
  assert property (pop |-> waiting[pop_entry]);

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
  logic                             touched;
  logic [       PAGE_MACS-1:0][7:0] owed_next;

  assign row = d_line[ROW_W-1:0];
  assign same_page = owed_page == d_line[SME_LINE_W-1:ROW_W];
  assign rekey_read = d_valid && d_request && d_entry[ENTRY_W-1] && !d_write;
  assign rekey_failed = rekey_read && read_failed;
  assign touched = rekey_failed || (landed && same_page) || (rekey_read && answered && same_page);

  always_comb begin
    owed_next = same_page ? owed : '0;
    if (rekey_failed && owed_next[row] == '0) owed_next[row] = '1;
    if ((rekey_read && answered) || landed) owed_next[row][slot] = 1'b0;
  end

  // List answers of a failed fill count like failures in D
  logic             lost_same;
  logic [ROW_W-1:0] lost_row;
  assign lost_row  = lost_line[ROW_W-1:0];
  assign lost_same = owed_page == lost_line[SME_LINE_W-1:ROW_W];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      owed_page <= '0;
      owed      <= '0;
    end else if (lost_valid && !touched) begin
      owed_page <= lost_line[SME_LINE_W-1:ROW_W];
      if (!lost_same) begin
        owed <= '0;
        owed[lost_row] <= ~(8'd1 << lost_slot);
      end else if (owed[lost_row] == '0) begin
        owed[lost_row] <= ~(8'd1 << lost_slot);
      end else begin
        owed[lost_row][lost_slot] <= 1'b0;
      end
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
    .ENTRY_W(ENTRY_W),
    .LIST_W (LIST_W)
) u_bankm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .clear         (clear),
    .d_valid       (d_valid),
    .d_request     (d_in == IN_REQ),
    .d_write       (d_req.write),
    .d_entry       (d_req.entry),
    .d_line        (d_line),
    .slot          (slot),
    .mshr_hit      (mshr_hit),
    .mshr_hit_state(mshr_state[mshr_hit_idx]),
    .append        (append),
    .append_list   (append_list),
    .wb_now        (wb_now),
    .wb_write      (wb_write),
    .wb_unsent     (wb_unsent),
    .release_mshr  (release_mshr),
    .inst_clear    (inst_clear),
    .alloc         (alloc),
    .answered      (op == OP_RSP || op == OP_MSHR || op == OP_FAIL),
    .read_failed   (op == OP_FAIL),
    .landed        (d_landed),
    .pop           (u_ans.pop),
    .pop_entry     (u_ans.head_entry),
    .lost_valid    (lost_valid),
    .lost_line     (lost_line),
    .lost_slot     (lost_slot),
    .wb_state      (wb_state)
);
