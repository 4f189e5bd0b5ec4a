// Assertions bound into the wait lists of both metadata banks
module sme_mcache_wait_chk #(
    parameter  int unsigned ENTRY_W = 8,
    parameter  int unsigned LISTS   = 41,
    parameter  int unsigned INFO_W  = 7,
    localparam int unsigned ENTRIES = 1 << ENTRY_W,
    localparam int unsigned LIST_W  = $clog2(LISTS)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic               append,
    input logic [ LIST_W-1:0] append_list,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ INFO_W-1:0] append_info,
    input logic [  LISTS-1:0] nonempty,
    input logic [ LIST_W-1:0] head_list,
    input logic [ENTRY_W-1:0] head_entry,
    input logic [ INFO_W-1:0] head_info,
    input logic               head_last,
    input logic               pop
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Shadow lists in append order, and the list and info of every waiting entry
  logic        [ENTRY_W-1:0] lists   [  LISTS] [$];
  logic        [ENTRIES-1:0] waiting;
  logic        [ LIST_W-1:0] owner   [ENTRIES];
  logic        [ INFO_W-1:0] recorded[ENTRIES];
  logic        [  LISTS-1:0] holds;
  logic                      named;
  int unsigned               size;
  logic        [ENTRY_W-1:0] oldest;
  logic                      leaving;

  always_comb begin
    for (int l = 0; l < LISTS; l++) holds[l] = lists[l].size() != 0;
    named   = int'(head_list) < LISTS;
    size    = named ? lists[head_list].size() : 0;
    oldest  = (size != 0) ? lists[head_list][0] : '0;
    leaving = pop && size != 0 && oldest == append_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int l = 0; l < LISTS; l++) lists[l].delete();
      waiting <= '0;
    end else begin
      if (pop && size != 0) begin
        void'(lists[head_list].pop_front());
        waiting[oldest] <= 1'b0;
      end
      if (append && int'(append_list) < LISTS) begin
        lists[append_list].push_back(append_entry);
        waiting[append_entry]  <= 1'b1;
        owner[append_entry]    <= append_list;
        recorded[append_entry] <= append_info;
      end
    end
  end

  // The banks append only an entry on no list (or the one leaving its list in the same
  // clock), pop only a list that holds something, and name only lists that exist
  a_wait_append_free :
  assert property (append |-> int'(append_list) < LISTS && (!waiting[append_entry] || leaving));
  a_wait_pop_held :
  assert property (pop |-> size != 0);

  // Nonempty follows the shadow
  a_wait_nonempty :
  assert property (nonempty == holds);

  // No entry is on two lists: a popped entry leaves the list it was appended to
  a_wait_one_list :
  assert property (pop |-> waiting[head_entry] && owner[head_entry] == head_list);

  // The head is the oldest entry of its list, with its info, so every entry leaves exactly
  // once and in append order
  a_wait_order :
  assert property (size != 0 |-> head_entry == oldest && head_info == recorded[head_entry]
      && head_last == (size == 1));

endmodule

bind sme_mcache_wait sme_mcache_wait_chk #(
    .ENTRY_W(ENTRY_W),
    .LISTS  (LISTS),
    .INFO_W (INFO_W)
) u_wait_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .append      (append),
    .append_list (append_list),
    .append_entry(append_entry),
    .append_info (append_info),
    .nonempty    (nonempty),
    .head_list   (head_list),
    .head_entry  (head_entry),
    .head_info   (head_info),
    .head_last   (head_last),
    .pop         (pop)
);
