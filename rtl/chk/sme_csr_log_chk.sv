// Assertions bound into sme_csr_log
module sme_csr_log_chk
  import sme_pkg::*;
#(
    parameter  int unsigned DEPTH   = 16,
    parameter  int unsigned LOST_W  = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned ENTRY_W = $bits(sme_log_class_e) + SME_LINE_W + SME_KEYID_W
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [        2:0]              valid,
    input logic [        2:0][ENTRY_W-1:0] entry,
    input logic                            pop,
    input logic                            head_valid,
    input logic [ENTRY_W-1:0]              head,
    input logic [COUNT_W-1:0]              count,
    input logic [ LOST_W-1:0]              lost_count,
    input logic                            lost
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  longint unsigned               owed;
  logic                          popped;
  logic            [ENTRY_W-1:0] entries  [$];
  logic            [ENTRY_W-1:0] expected;
  int unsigned                   held;
  logic            [        2:0] taken;

  assign popped = pop && head_valid;

  // Sources are taken in order while there is room, and a pop in the same cycle makes none
  always_comb begin
    int unsigned room;
    room = DEPTH - int'(count);
    for (int source = 0; source < 3; source++) begin
      taken[source] = valid[source] && (room != 0);
      if (taken[source]) room = room - 1;
    end
    held = entries.size();
    expected = (held != 0) ? entries[0] : '0;
  end

  // Reference queue
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries.delete();
    end else begin
      if (popped && held != 0) void'(entries.pop_front());
      for (int source = 0; source < 3; source++) begin
        if (taken[source]) entries.push_back(entry[source]);
      end
    end
  end
  // Pushes less pops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed <= 0;
    end else begin
      owed <= owed + longint'($countones(valid)) - longint'(popped);
    end
  end

  a_log_no_overflow :
  assert property (count <= COUNT_W'(DEPTH) && held == int'(count) && head_valid == (count != '0));

  // Entries plus the lost count equal the pushes less the pops, until the lost count
  // saturates. It never saturates early.
  a_log_accounted :
  assert property (lost_count != '1 |-> owed == longint'(count) + longint'(lost_count));
  a_log_saturated :
  assert property (owed >= longint'(count) + longint'(lost_count));

  // Entries leave in arrival order, sources of one cycle in source order
  a_log_order :
  assert property (head_valid |-> head == expected);

  // A push is lost only when the log fills in that cycle
  a_log_lost_full :
  assert property (lost |=> count == COUNT_W'(DEPTH) - COUNT_W'($past(popped)));

endmodule

bind sme_csr_log sme_csr_log_chk #(
    .DEPTH (DEPTH),
    .LOST_W(LOST_W)
) u_log_chk (
    .clk(clk),
    .rst_n(rst_n),
    .valid({log_meta.valid, log_trk.valid, log_in.valid}),
    .entry({
      log_meta.log_class,
      log_meta.line,
      log_meta.keyid,
      log_trk.log_class,
      log_trk.line,
      log_trk.keyid,
      log_in.log_class,
      log_in.line,
      log_in.keyid
    }),
    .pop(pop),
    .head_valid(head_valid),
    .head({head_class, head_line, head_keyid}),
    .count(count),
    .lost_count(lost_count),
    .lost(lost)
);
