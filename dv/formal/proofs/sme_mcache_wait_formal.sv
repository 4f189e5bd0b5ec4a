// Formal harness of sme_mcache_wait
module sme_mcache_wait_formal #(
    parameter  int unsigned ENTRY_W = 2,
    parameter  int unsigned LISTS   = 3,
    parameter  int unsigned INFO_W  = 2,
    localparam int unsigned ENTRIES = 1 << ENTRY_W,
    localparam int unsigned LIST_W  = $clog2(LISTS),
    localparam int unsigned COUNT_W = ENTRY_W + 1
) (
    input logic               clk,
    input logic               rst_n,
    input logic               clear,
    input logic               append,
    input logic [ LIST_W-1:0] append_list,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ INFO_W-1:0] append_info,
    input logic [ LIST_W-1:0] head_list,
    input logic               pop
);

  logic [  LISTS-1:0] nonempty;
  logic [ENTRY_W-1:0] head_entry;
  logic [ INFO_W-1:0] head_info;
  logic               head_last;

  sme_mcache_wait #(
      .ENTRY_W(ENTRY_W),
      .LISTS  (LISTS),
      .INFO_W (INFO_W)
  ) u_wait (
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

  // Shadow lists in append order, the entries on them and their info
  logic               started = 1'b0;
  logic [ENTRY_W-1:0] queue          [  LISTS] [ENTRIES];
  logic [COUNT_W-1:0] count          [  LISTS];
  logic [ENTRIES-1:0] waiting;
  logic [ INFO_W-1:0] recorded       [ENTRIES];
  logic               leaving;
  logic [COUNT_W-1:0] place;
  logic [ENTRIES-1:0] listed;

  assign leaving = pop && queue[head_list][0] == append_entry;

  // The pop leaves first, so an append behind it takes the place it frees
  assign place   = count[append_list] - COUNT_W'(pop && append_list == head_list);

  always_comb begin
    listed = '0;
    for (int l = 0; l < LISTS; l++) begin
      for (int k = 0; k < ENTRIES; k++) begin
        if (COUNT_W'(k) < count[l]) listed[queue[l][k]] = 1'b1;
      end
    end
  end

  // Start from reset. The banks append only an entry on no list (or the one leaving its list
  // in the same clock), pop only a list that holds something, and name only lists that exist.
  always_comb begin
    if (!started) assume (!rst_n);
    if (append) assume (int'(append_list) < LISTS && (!waiting[append_entry] || leaving));
    if (pop) assume (int'(head_list) < LISTS && count[head_list] != '0);
  end

  always_ff @(posedge clk) begin
    started <= 1'b1;
    if (!rst_n || clear) begin
      waiting <= '0;
      for (int l = 0; l < LISTS; l++) count[l] <= '0;
    end else begin
      if (pop) begin
        waiting[queue[head_list][0]] <= 1'b0;
        for (int k = 0; k + 1 < ENTRIES; k++) queue[head_list][k] <= queue[head_list][k+1];
        count[head_list] <= count[head_list] - 1'b1;
      end
      if (append) begin
        waiting[append_entry] <= 1'b1;
        recorded[append_entry] <= append_info;
        queue[append_list][place] <= append_entry;
        count[append_list] <= place + 1'b1;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Nonempty follows the shadow
      for (int l = 0; l < LISTS; l++) assert (nonempty[l] == (count[l] != '0));

      // The head is the oldest entry of its list, with its info, so every entry leaves
      // exactly once and in append order
      if (int'(head_list) < LISTS && count[head_list] != '0) begin
        assert (head_entry == queue[head_list][0]);
        assert (head_info == recorded[head_entry]);
        assert (head_last == (count[head_list] == COUNT_W'(1)));
      end

      // No entry is on two lists. Each list's links run from its head through its own shadow
      // entries to its tail, and an entry is in at most one place of one shadow list.
      for (int l = 0; l < LISTS; l++) begin
        assert (count[l] <= COUNT_W'(ENTRIES));
        if (count[l] != '0) begin
          assert (u_wait.head[l] == queue[l][0]);
          assert (u_wait.tail[l] == queue[l][count[l]-1'b1]);
        end
        for (int k = 0; k < ENTRIES; k++) begin
          if (COUNT_W'(k) < count[l]) begin
            assert (u_wait.info[queue[l][k]] == recorded[queue[l][k]]);
            if (COUNT_W'(k + 1) < count[l]) assert (u_wait.next[queue[l][k]] == queue[l][k+1]);
            for (int m = 0; m < LISTS; m++) begin
              for (int j = 0; j < ENTRIES; j++) begin
                if ((m > l || (m == l && j > k)) && COUNT_W'(j) < count[m]) begin
                  assert (queue[l][k] != queue[m][j]);
                end
              end
            end
          end
        end
      end

      // An entry waits exactly while it is on a list
      assert (waiting == listed);
    end
  end

endmodule
