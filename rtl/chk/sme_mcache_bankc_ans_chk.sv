// Assertions on bank C's answer engine, bound into sme_mcache_bankc_ans
module sme_mcache_bankc_ans_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned ENTRY_W = 8,
    localparam int unsigned ENTRIES = 1 << ENTRY_W,
    localparam int unsigned LIST_W  = $clog2(SME_MSHRS + SME_WB + 1)
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        clear,
    input logic                        append,
    input logic          [ LIST_W-1:0] append_list,
    input logic          [ENTRY_W-1:0] append_entry,
    input logic                        a_valid,
    input logic          [        1:0] a_kind,
    input logic                        a_copy,
    input sme_mshr_idx_t               a_mshr,
    input logic          [ENTRY_W-1:0] a_entry,
    input logic                        again,
    input logic                        overflow_now
);

  // Entries on each MSHR list from their append to their answer, and those that were on
  // it when an overflow of that list was answered
  logic [ENTRIES-1:0] waiting  [SME_MSHRS];
  logic [ENTRIES-1:0] behind   [SME_MSHRS];
  logic               answered;
  logic [ENTRIES-1:0] joined;

  assign answered = a_valid && a_copy && a_kind == 2'd0;

  always_comb begin
    joined = '0;
    if (append && append_list < LIST_W'(SME_MSHRS)) joined[append_entry] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        waiting[x] <= '0;
        behind[x]  <= '0;
      end
    end else begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        logic [ENTRIES-1:0] list_now;
        list_now = waiting[x] | (append_list == LIST_W'(x) ? joined : '0);
        if (a_valid && a_copy && a_mshr == SME_MSHR_W'(x)) list_now[a_entry] = 1'b0;
        waiting[x] <= list_now;
        if (overflow_now && a_mshr == SME_MSHR_W'(x)) begin
          behind[x] <= list_now;
        end else if (a_valid && a_copy && a_mshr == SME_MSHR_W'(x)) begin
          behind[x][a_entry] <= 1'b0;
        end
      end
    end
  end

  // An overflow hands back exactly the requests that were behind it on its list, and
  // answers the ones appended after it, so no request circles through the list for good
  a_ans_overflow_behind :
  assert property (@(posedge clk) disable iff (!rst_n || clear)
      answered |-> again == behind[a_mshr][a_entry]);

endmodule

bind sme_mcache_bankc_ans sme_mcache_bankc_ans_chk #(
    .ENTRY_W(ENTRY_W)
) u_ans_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .append      (append),
    .append_list (append_list),
    .append_entry(append_entry),
    .a_valid     (a_valid),
    .a_kind      (a_kind),
    .a_copy      (a_copy),
    .a_mshr      (a_mshr),
    .a_entry     (a_entry),
    .again       (again),
    .overflow_now(overflow_now)
);
