// Wait lists of bank M and the engine that answers them. Reads wait on the list of the
// MSHR that fetches their MAC line, and once that MSHR holds its line we answer the list
// in order, one read per clock, from the MSHR copy. Requests that met a sent write-back
// entry get again at its B, and requests that could not start their miss get again one
// per release of an MSHR, walk slot or write-back entry. Answers leave from a register.
module sme_mcache_bankm_ans
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned ENTRY_W = 8,
    localparam int unsigned LISTS   = SME_MSHRS + SME_WB_BANK + 1,
    localparam int unsigned LIST_W  = $clog2(LISTS)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Appends from D
    input logic               append,
    input logic [ LIST_W-1:0] append_list,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [        2:0] append_slot,

    output logic [LISTS-1:0] nonempty,

    // MSHR copies
    input sme_mshr_state_e                 mshr_state[SME_MSHRS],
    input logic            [SME_MSHRS-1:0] mshr_mac,
    input sme_line_t                       mshr_line [SME_MSHRS],
    input sme_data_t                       mshr_data [SME_MSHRS],
    input logic            [          7:0] mshr_mask [SME_MSHRS],

    // Requests decided in D
    input logic               look_valid,
    input logic [ENTRY_W-1:0] look_entry,

    // Failed MAC fills kept for the retry list, which may not install yet
    output logic [SME_MSHRS-1:0] mshr_held,

    // Wake-ups
    input logic        wb_b,
    input sme_wb_idx_t wb_b_idx,
    input logic        release_any,

    // Answers
    output logic                      ans_valid,
    output logic [       ENTRY_W-1:0] ans_entry,
    output logic [SME_MAC_SLOT_W-1:0] ans_slot,
    output logic                      ans_fail,
    output logic                      ans_again,

    // Failed re-encryption reads, for the lost-slot record
    output logic            lost_valid,
    output sme_line_t       lost_line,
    output logic      [2:0] lost_slot,

    output logic busy
);

  localparam int unsigned WB_LIST = SME_MSHRS;
  localparam int unsigned RETRY_LIST = SME_MSHRS + SME_WB_BANK;
  localparam int unsigned CREDIT_W = 2;

  // List table
  logic [ LIST_W-1:0] head_list;
  logic [ENTRY_W-1:0] head_entry;
  logic [        2:0] head_info;
  logic               pop;

  sme_mcache_wait #(
      .ENTRY_W(ENTRY_W),
      .LISTS  (LISTS),
      .INFO_W (3)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .append      (append),
      .append_list (append_list),
      .append_entry(append_entry),
      .append_info (append_slot),
      .nonempty    (nonempty),
      .head_list   (head_list),
      .head_entry  (head_entry),
      .head_info   (head_info),
      // Lists end when they are empty, so the last entry needs no flag
      /* verilator lint_off PINCONNECTEMPTY */
      .head_last   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop         (pop)
  );

  // Write-back entries whose B has come, until their lists are empty
  logic [SME_WB_BANK-1:0] drain;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      drain <= '0;
    end else begin
      for (int unsigned e = 0; e < SME_WB_BANK; e++) begin
        if (wb_b && wb_b_idx == sme_wb_idx_t'(SME_WB_BANK + e)) begin
          drain[e] <= 1'b1;
        end else if (!nonempty[WB_LIST+e]) begin
          drain[e] <= 1'b0;
        end
      end
    end
  end

  // Retry credits, one per release. A release while the list is empty is dropped, except
  // in the clock of an append, which may have missed the room it made.
  logic [CREDIT_W-1:0] credit;
  logic                retry_pop;
  logic                retry_append;
  logic                credit_pop;
  logic                flush;
  logic                a_valid;
  logic [ ENTRY_W-1:0] a_entry;
  assign credit_pop   = retry_pop && !flush;
  assign retry_append = append && append_list == LIST_W'(RETRY_LIST);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      credit <= '0;
    end else if (!nonempty[RETRY_LIST] && !retry_append) begin
      credit <= '0;
    end else if (release_any && !credit_pop && credit != '1) begin
      credit <= credit + 1'b1;
    end else if (!release_any && credit_pop) begin
      credit <= credit - 1'b1;
    end
  end

  // Pick one list per clock: retries, then drained write-back entries, then MSHR lists
  // whose line has arrived or failed
  logic          [SME_MSHRS-1:0] ready;
  logic                          mshr_go;
  sme_mshr_idx_t                 mshr_pick;
  logic                          wb_go;
  logic          [   LIST_W-1:0] wb_list;

  always_comb begin
    mshr_go   = 1'b0;
    mshr_pick = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      ready[x] = mshr_mac[x] && nonempty[x] &&
          (mshr_state[x] == SME_MSHR_ARRIVED || mshr_state[x] == SME_MSHR_FAILED);
      if (ready[x]) begin
        mshr_go   = 1'b1;
        mshr_pick = sme_mshr_idx_t'(x);
      end
    end
    wb_go   = 1'b0;
    wb_list = '0;
    for (int e = SME_WB_BANK - 1; e >= 0; e--) begin
      if (drain[e] && nonempty[WB_LIST+e]) begin
        wb_go   = 1'b1;
        wb_list = LIST_W'(WB_LIST + e);
      end
    end
  end

  // Poisoned fills and the retry list. A failed MAC MSHR is held until every read that
  // was on the retry list at its failure has been handed back and has met it again in D,
  // so one poisoned line is fetched and logged once. Credit passes stop meanwhile.
  localparam int unsigned ENTRIES = 1 << ENTRY_W;

  logic [SME_MSHRS-1:0] failed_seen;
  logic [SME_MSHRS-1:0] fail_new;
  logic [SME_MSHRS-1:0] held;
  logic                 holding;
  logic                 fail_pending;
  logic [  ENTRY_W-1:0] retry_tail;
  logic [  ENTRY_W-1:0] flush_tail;
  logic [  ENTRIES-1:0] retried;
  logic [    ENTRY_W:0] out_count;
  logic                 a_retry;
  logic                 out_set;
  logic                 out_clear;
  logic                 release_held;

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      fail_new[x] = mshr_state[x] == SME_MSHR_FAILED && mshr_mac[x] && !failed_seen[x];
    end
  end

  assign mshr_held = held | fail_new;
  assign out_set = a_valid && a_retry && !retried[a_entry];
  assign out_clear = look_valid && retried[look_entry];
  assign release_held = holding && !fail_pending && !flush && out_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed_seen <= '0;
      held <= '0;
      holding <= 1'b0;
      fail_pending <= 1'b0;
      flush <= 1'b0;
      retried <= '0;
      out_count <= '0;
    end else begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        failed_seen[x] <= mshr_state[x] == SME_MSHR_FAILED && mshr_mac[x];
      end
      held <= (release_held ? '0 : held) | fail_new;
      fail_pending <= fail_new != '0;
      holding <= (holding && !release_held) || fail_pending;
      if (out_clear) retried[look_entry] <= 1'b0;
      if (a_valid && a_retry) retried[a_entry] <= 1'b1;
      out_count <= out_count + (ENTRY_W + 1)'(out_set) - (ENTRY_W + 1)'(out_clear);

      // The tail is taken a clock after the failure, with no retry pop in between, so it
      // is still on the list
      if (fail_pending && (nonempty[RETRY_LIST] || retry_append)) begin
        flush <= 1'b1;
      end else if (retry_pop && flush && head_entry == flush_tail) begin
        flush <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (retry_append) retry_tail <= append_entry;
    if (fail_pending) flush_tail <= retry_append ? append_entry : retry_tail;
  end

  assign retry_pop = nonempty[RETRY_LIST] && !fail_pending && (flush || (credit != '0 && !holding));
  assign pop = retry_pop || wb_go || mshr_go;
  assign head_list = retry_pop ? LIST_W'(RETRY_LIST) : wb_go ? wb_list : LIST_W'(mshr_pick);

  // A: the popped entry
  logic                a_again;
  logic          [2:0] a_slot;
  sme_mshr_idx_t       a_mshr;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= pop;
    end
  end

  always_ff @(posedge clk) begin
    a_again <= retry_pop || wb_go;
    a_retry <= retry_pop;
    a_entry <= head_entry;
    a_slot  <= head_info;
    a_mshr  <= mshr_pick;
  end

  // B: the slot from the MSHR copy. A poisoned fill merged nothing, so only the slots
  // that writes merged hold a value.
  logic [SME_MAC_SLOT_W-1:0] copy_slot;
  logic                      copy_valid;
  logic                      copy_failed;
  always_comb begin
    copy_slot = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      copy_slot = copy_slot | (mshr_data[x][SME_MAC_SLOT_W*a_slot+:SME_MAC_SLOT_W] &
          {SME_MAC_SLOT_W{a_mshr == SME_MSHR_W'(x)}});
    end
    copy_valid  = mshr_mask[a_mshr][a_slot];
    copy_failed = mshr_state[a_mshr] == SME_MSHR_FAILED;
  end

  logic fail;
  assign fail = !a_again && copy_failed && !copy_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ans_valid  <= 1'b0;
      lost_valid <= 1'b0;
    end else begin
      ans_valid  <= a_valid;
      lost_valid <= a_valid && fail && a_entry[ENTRY_W-1];
    end
  end

  always_ff @(posedge clk) begin
    ans_entry <= a_entry;
    ans_slot  <= copy_slot;
    ans_fail  <= fail;
    ans_again <= a_again;
    lost_line <= mshr_line[a_mshr];
    lost_slot <= a_slot;
  end

  assign busy = (nonempty != '0) || a_valid || ans_valid || holding || fail_pending;

endmodule
