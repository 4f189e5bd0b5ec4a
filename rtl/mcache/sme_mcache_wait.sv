// Wait lists of one metadata bank. Requests that cannot be answered yet wait in lists
// threaded through a table indexed by their client entry, so every entry can wait at
// once and the bank's request port never closes for lack of room. Each list has a
// head and a tail in flops, and an entry is on at most one list at a time. One append
// and one pop per clock, to any lists, the same one included.
module sme_mcache_wait #(
    parameter  int unsigned ENTRY_W = 8,
    parameter  int unsigned LISTS   = 41,
    parameter  int unsigned INFO_W  = 7,
    localparam int unsigned ENTRIES = 1 << ENTRY_W,
    localparam int unsigned LIST_W  = $clog2(LISTS)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Append at a tail
    input logic               append,
    input logic [ LIST_W-1:0] append_list,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ INFO_W-1:0] append_info,

    // Lists that hold anything
    output logic [LISTS-1:0] nonempty,

    // Head of one list, and its pop
    input  logic [ LIST_W-1:0] head_list,
    output logic [ENTRY_W-1:0] head_entry,
    output logic [ INFO_W-1:0] head_info,
    output logic               head_last,
    input  logic               pop
);

  logic [ENTRY_W-1:0] next[ENTRIES];
  logic [ INFO_W-1:0] info[ENTRIES];
  logic [ENTRY_W-1:0] head[  LISTS];
  logic [ENTRY_W-1:0] tail[  LISTS];

  assign head_entry = head[head_list];
  assign head_info  = info[head_entry];
  assign head_last  = head_entry == tail[head_list];

  // A pop that empties its list while an append joins the same list hands the head
  // straight to the new entry, because its link was never written
  logic pop_empties;
  logic append_same;
  assign pop_empties = pop && head_last;
  assign append_same = append && append_list == head_list;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      nonempty <= '0;
    end else begin
      if (pop_empties && !append_same) nonempty[head_list] <= 1'b0;
      if (append) nonempty[append_list] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      head[head_list] <= (pop_empties && append_same) ? append_entry : next[head_entry];
    end
    if (append) begin
      if (!nonempty[append_list] || (pop_empties && append_same)) begin
        head[append_list] <= append_entry;
      end else begin
        next[tail[append_list]] <= append_entry;
      end
      tail[append_list]  <= append_entry;
      info[append_entry] <= append_info;
    end
  end

endmodule
