// Wait lists of bank C and the engine that answers them. A request waits on the list of
// the MSHR, write-back entry or retry slot that its lookup met, and one list at a time is
// served a request per clock: a verified MSHR answers from its own copy and writes the
// new minor back into it, a failed MSHR or a stuck write-back entry answers with fail,
// and a write-back B or a released MSHR or walk slot hands requests back with again.
module sme_mcache_bankc_ans
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned ENTRY_W    = 8,
    localparam int unsigned LISTS      = SME_MSHRS + SME_WB + 1,
    localparam int unsigned LIST_W     = $clog2(LISTS),
    localparam int unsigned INFO_W     = SME_PAGE_LINES_LOG2 + 1,
    localparam int unsigned RETRY_LIST = LISTS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Appends from D
    input logic               append,
    input logic [ LIST_W-1:0] append_list,
    input logic [ENTRY_W-1:0] append_entry,
    input logic [ INFO_W-1:0] append_info,

    // Tracker lookups decided in D. One that was handed back from the retry list and
    // neither took a walk nor went back on that list passes its credit on.
    input logic               look_valid,
    input logic [ENTRY_W-1:0] look_entry,
    input logic               look_again,
    input logic               look_took,

    // What the lists wait for
    input sme_mshr_state_e                 mshr_state[SME_MSHRS],
    input logic            [SME_MSHRS-1:0] mshr_mac,
    input sme_data_t                       mshr_data [SME_MSHRS],
    input sme_wb_state_e                   wb_state  [   SME_WB],
    input logic                            mshr_freed,
    input logic            [SME_WALKS-1:0] walk_done,

    // Overflows answered from a copy leave their line pinned at its install
    input  logic                          pin_enable,
    input  logic                          unpin,
    input  sme_mshr_idx_t                 unpin_idx,
    output logic          [SME_MSHRS-1:0] pin_at_install,

    // Minor written into the copy
    output logic                                    mshr_write,
    output sme_mshr_idx_t                           mshr_write_idx,
    output logic          [SME_PAGE_LINES_LOG2-1:0] mshr_write_slot,
    output logic          [        SME_MINOR_W-1:0] mshr_write_minor,

    // MSHRs whose list is not done, so they may be neither installed nor dropped
    output logic [SME_MSHRS-1:0] mshr_hold,

    // Answers
    output logic                        ans_valid,
    output logic      [    ENTRY_W-1:0] ans_entry,
    output logic      [SME_MAJOR_W-1:0] ans_major,
    output logic      [SME_MINOR_W-1:0] ans_minor,
    output logic                        ans_overflow,
    output logic                        ans_fail,
    output sme_data_t                   ans_line,
    output logic                        ans_again,

    output logic busy
);

  typedef enum logic [1:0] {
    KIND_ANSWER = 2'd0,
    KIND_FAIL   = 2'd1,
    KIND_AGAIN  = 2'd2
  } kind_e;

  // ---------------------------------------------------------------------------------
  // List table

  logic [    LISTS-1:0] nonempty;
  logic [   LIST_W-1:0] serve_list;
  logic [  ENTRY_W-1:0] head_entry;
  logic [   INFO_W-1:0] head_info;
  logic                 head_gen;
  logic                 pop;

  // Each MSHR list carries a generation bit that an overflow answered from the copy
  // flips. The lists are in order, so the entries still of the old generation are
  // exactly those that were behind the overflow, and only they are handed back.
  logic [SME_MSHRS-1:0] gen;
  logic                 append_gen;
  logic [     INFO_W:0] append_word;
  logic [     INFO_W:0] head_word;
  assign append_gen = append_list < LIST_W'(SME_MSHRS) && gen[sme_mshr_idx_t'(append_list)];
  assign append_word = {append_gen, append_info};
  assign {head_gen, head_info} = head_word;

  sme_mcache_wait #(
      .ENTRY_W(ENTRY_W),
      .LISTS  (LISTS),
      .INFO_W (INFO_W + 1)
  ) u_wait (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .append      (append),
      .append_list (append_list),
      .append_entry(append_entry),
      .append_info (append_word),
      .nonempty    (nonempty),
      .head_list   (serve_list),
      .head_entry  (head_entry),
      .head_info   (head_word),
      /* verilator lint_off PINCONNECTEMPTY */
      .head_last   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .pop         (pop)
  );

  // ---------------------------------------------------------------------------------
  // Retry credits, one per release of an MSHR or a walk slot

  logic [2:0] credit;
  logic [1:0] released;

  // Failed fetches and the retry list. A failed MSHR is held until every request that was
  // on the retry list at its failure has been handed back and has met it again in D, so
  // one bad line is fetched and logged once. Credit passes stop meanwhile.
  logic       holding;
  logic       fail_pending;
  logic       flush;
  assign released = 2'(mshr_freed) + 2'(walk_done != '0);

  // ---------------------------------------------------------------------------------
  // S: pick a list that can be served

  logic  [LISTS-1:0] ready;
  kind_e             ready_kind[LISTS];
  always_comb begin
    for (int unsigned l = 0; l < LISTS; l++) begin
      ready[l] = 1'b0;
      ready_kind[l] = KIND_AGAIN;
      if (l < SME_MSHRS) begin
        ready[l] = mshr_state[l] == SME_MSHR_VERIFIED || mshr_state[l] == SME_MSHR_FAILED;
        ready_kind[l] = (mshr_state[l] == SME_MSHR_FAILED) ? KIND_FAIL : KIND_ANSWER;
      end else if (l < SME_MSHRS + SME_WB) begin
        ready[l] = wb_state[l-SME_MSHRS] == SME_WB_FREE || wb_state[l-SME_MSHRS] == SME_WB_STUCK;
        ready_kind[l] = (wb_state[l-SME_MSHRS] == SME_WB_STUCK) ? KIND_FAIL : KIND_AGAIN;
      end else begin
        ready[l] = (credit != '0 && !holding && !fail_pending) || (flush && !fail_pending);
      end
      ready[l] = ready[l] && nonempty[l];
    end
  end

  logic              pick_valid;
  logic [LIST_W-1:0] pick;
  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int l = LISTS - 1; l >= 0; l--) begin
      if (ready[l]) begin
        pick_valid = 1'b1;
        pick = LIST_W'(l);
      end
    end
    if (flush && ready[RETRY_LIST]) pick = LIST_W'(RETRY_LIST);
  end

  logic serve_valid;
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      serve_valid <= 1'b0;
    end else begin
      serve_valid <= pick_valid;
    end
    serve_list <= pick;
  end

  // ---------------------------------------------------------------------------------
  // H: pop the head and read the copy. The list is checked again, because the pop of
  // the previous clock may have emptied it.

  assign pop = serve_valid && ready[serve_list];

  sme_mshr_idx_t serve_mshr;
  sme_data_t     copy_read;
  assign serve_mshr = sme_mshr_idx_t'(serve_list);
  always_comb begin
    copy_read = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      copy_read = copy_read | (mshr_data[x] & {SME_DATA_W{serve_mshr == SME_MSHR_W'(x)}});
    end
  end

  logic                        a_valid;
  kind_e                       a_kind;
  logic          [ENTRY_W-1:0] a_entry;
  logic          [ INFO_W-1:0] a_info;
  logic                        a_gen;
  sme_mshr_idx_t               a_mshr;
  logic                        a_copy;
  logic                        a_retry;
  sme_data_t                   a_line;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      a_valid <= 1'b0;
    end else begin
      a_valid <= pop;
    end
    a_kind  <= ready_kind[serve_list];
    a_entry <= head_entry;
    a_info  <= head_info;
    a_gen   <= head_gen;
    a_mshr  <= serve_mshr;
    a_copy  <= serve_list < LIST_W'(SME_MSHRS);
    a_retry <= serve_list == LIST_W'(RETRY_LIST);
    a_line  <= copy_read;
  end

  // ---------------------------------------------------------------------------------
  // A: answer. The copy was read before the minor of the previous answer landed, so that
  // minor is forwarded.

  logic                                    last_write;
  sme_mshr_idx_t                           last_idx;
  logic          [SME_PAGE_LINES_LOG2-1:0] last_slot;
  logic          [        SME_MINOR_W-1:0] last_minor;
  logic                                    behind;

  sme_data_t                               line_now;
  logic          [SME_PAGE_LINES_LOG2-1:0] slot;
  logic                                    inc;
  logic          [        SME_MINOR_W-1:0] minor;
  logic                                    overflow;
  logic                                    again;

  always_comb begin
    line_now = a_line;
    if (last_write && last_idx == a_mshr) begin
      line_now[SME_CTR_MINOR_LSB+SME_MINOR_W*last_slot+:SME_MINOR_W] = last_minor;
    end
    slot = a_info[SME_PAGE_LINES_LOG2-1:0];
    inc = a_info[INFO_W-1];
    minor = line_now[SME_CTR_MINOR_LSB+SME_MINOR_W*slot+:SME_MINOR_W];
    overflow = inc && minor == '1;
    // An overflow ends its list: what was behind it goes back to the tracker
    behind = a_copy && a_gen != gen[a_mshr];
    again = (a_kind == KIND_AGAIN) || (a_kind == KIND_ANSWER && behind);
  end

  assign mshr_write = a_valid && a_kind == KIND_ANSWER && !again && inc && !overflow;
  assign mshr_write_idx = a_mshr;
  assign mshr_write_slot = slot;
  assign mshr_write_minor = minor + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_write <= 1'b0;
      ans_valid  <= 1'b0;
    end else begin
      last_write <= mshr_write;
      ans_valid  <= a_valid;
    end
    last_idx <= mshr_write_idx;
    last_slot <= mshr_write_slot;
    last_minor <= mshr_write_minor;
    ans_entry <= a_entry;
    ans_major <= line_now[SME_CTR_MAJOR_LSB+:SME_MAJOR_W];
    ans_minor <= (inc && !overflow) ? minor + 1'b1 : minor;
    ans_overflow <= a_kind == KIND_ANSWER && !again && overflow;
    ans_fail <= a_kind == KIND_FAIL;
    ans_again <= again;
    ans_line <= line_now;
  end

  // ---------------------------------------------------------------------------------
  // Per-MSHR state, credits

  // Without the pass-on, the lines of a cold page that all wait on the retry list would
  // need a release each, although only the first of them takes a walk
  localparam int unsigned ENTRIES = 1 << ENTRY_W;
  logic [ENTRIES-1:0] retried;
  logic               look_retry;
  logic               pass_on;
  assign look_retry = append && append_list == LIST_W'(RETRY_LIST);
  assign pass_on = look_valid && retried[look_entry] && !look_again && !look_took && !look_retry;

  logic [3:0] credit_next;
  assign credit_next = 4'(credit) + 4'(released) + 4'(pass_on) -
      4'(pop && serve_list == LIST_W'(RETRY_LIST) && !flush);

  logic overflow_now;
  assign overflow_now = a_valid && a_kind == KIND_ANSWER && a_copy && !again && overflow;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      gen <= '0;
      pin_at_install <= '0;
      credit <= '0;
      retried <= '0;
    end else begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (mshr_state[x] == SME_MSHR_FREE) pin_at_install[x] <= 1'b0;
      end

      // The requests behind an overflow go back. Requests appended after its answer are
      // answered from the copy as a way would answer them, and the tracker's page hold
      // sorts them out. Handing those back too kept reads whose fetch was out circling
      // through the list, which held the MSHR, so the line was never installed and the
      // page never went quiet.
      if (overflow_now) begin
        gen[a_mshr] <= !gen[a_mshr];
        if (pin_enable) pin_at_install[a_mshr] <= 1'b1;
      end
      if (unpin) pin_at_install[unpin_idx] <= 1'b0;

      if (look_valid && !look_again) retried[look_entry] <= 1'b0;
      if (a_valid && a_retry) retried[a_entry] <= 1'b1;

      // Saturating, and kept while the list is empty, because a release can come while
      // the request that waits for it is still on its way to D
      credit <= credit_next > 4'd7 ? 3'd7 : credit_next[2:0];
    end
  end

  // Hold of failed MSHRs
  logic [SME_MSHRS-1:0] failed_seen;
  logic [SME_MSHRS-1:0] fail_new;
  logic [SME_MSHRS-1:0] held;
  logic [  ENTRY_W-1:0] retry_tail;
  logic [  ENTRY_W-1:0] flush_tail;
  logic [    ENTRY_W:0] out_count;
  logic                 out_set;
  logic                 out_clear;
  logic                 flush_pop;
  logic                 release_held;

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      fail_new[x] = mshr_state[x] == SME_MSHR_FAILED && !mshr_mac[x] && !failed_seen[x];
    end
  end

  assign out_set = a_valid && a_retry && !retried[a_entry];
  assign out_clear = look_valid && !look_again && retried[look_entry];
  assign flush_pop = pop && serve_list == LIST_W'(RETRY_LIST) && flush;
  assign release_held = holding && !fail_pending && !flush && out_count == '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      failed_seen <= '0;
      held <= '0;
      holding <= 1'b0;
      fail_pending <= 1'b0;
      flush <= 1'b0;
      out_count <= '0;
    end else begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        failed_seen[x] <= mshr_state[x] == SME_MSHR_FAILED;
      end
      held <= (release_held ? '0 : held) | fail_new;
      fail_pending <= fail_new != '0;
      holding <= (holding && !release_held) || fail_pending;
      out_count <= out_count + (ENTRY_W + 1)'(out_set) - (ENTRY_W + 1)'(out_clear);

      // The tail is taken a clock after the failure, with no retry pass in between, so
      // it is still on the list
      if (fail_pending && (nonempty[RETRY_LIST] || look_retry)) begin
        flush <= 1'b1;
      end else if (flush_pop && head_entry == flush_tail) begin
        flush <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (look_retry) retry_tail <= append_entry;
    if (fail_pending) flush_tail <= look_retry ? append_entry : retry_tail;
  end

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      mshr_hold[x] = nonempty[x] || (a_valid && a_copy && a_mshr == SME_MSHR_W'(x)) ||
          held[x] || fail_new[x];
    end
  end

  assign busy = (nonempty != '0) || serve_valid || a_valid || holding || fail_pending;

endmodule
