// Page hold of the tracker. A GCM line on a page that waits for re-encryption does not
// start: it is caught when it would take its counter or send its read, and it goes again
// once the page is released. Writes whose minor would pass 63 are held the same way and
// queued at the rekey unit. The drain answer says when nothing started on the page being
// drained is left, counting entries and posted writes.
module sme_trk_hold
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    parameter  int unsigned NUM_TRK = 128,
    parameter  int unsigned NUM_PWT = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK)
) (
    input logic clk,
    input logic rst_n,

    // Entries and posted writes
    input sme_trk_st_e [NUM_TRK-1:0] e_state,
    input sme_line_t   [NUM_TRK-1:0] e_line,
    input sme_keyid_t  [NUM_TRK-1:0] e_keyid,
    input logic        [NUM_TRK-1:0] e_valid,
    input logic        [NUM_TRK-1:0] e_wr,
    input logic        [NUM_TRK-1:0] e_gcm,
    input logic        [NUM_TRK-1:0] g_pend,
    input logic        [NUM_PWT-1:0] p_valid,
    input sme_line_t   [NUM_PWT-1:0] p_line,

    // Lines that would start, and overflowing writes
    input logic [NUM_TRK-1:0]            go,
    input logic [        1:0]            ovf_valid,
    input logic [        1:0][IDX_W-1:0] ovf_idx,
    input logic [NUM_TRK-1:0]            pick_ar,

    // Hold state towards the entries
    output logic [NUM_TRK-1:0] block,
    output logic [NUM_TRK-1:0] held,
    output logic [NUM_TRK-1:0] retry,
    output logic [NUM_TRK-1:0] keep,
    output logic [NUM_TRK-1:0] ar_want,

    // Some page is queued or under re-encryption
    output logic busy,

    sme_rekey_if.trk rekey
);

  localparam int unsigned PAGES = rekey.PAGES;
  localparam int unsigned CNT_W = $clog2(NUM_TRK + 1);

  logic [NUM_TRK-1:0] block_now;
  logic [NUM_TRK-1:0] armed_q;
  logic [NUM_TRK-1:0] busy_e;
  logic [NUM_PWT-1:0] busy_p;

  // Overflow queue and its output register
  logic [0:0][IDX_W-1:0] ovf_head;
  logic [CNT_W-1:0] ovf_count;
  logic ovf_pop;
  logic out_valid_q;
  logic [IDX_W-1:0] out_idx_q;
  sme_line_t out_line_q;
  sme_keyid_t out_keyid_q;
  logic out_live;
  logic out_free;
  logic out_valid_d;
  logic [IDX_W-1:0] out_idx_d;
  logic out_live_q;
  logic [NUM_TRK-1:0] held_d;
  logic [NUM_TRK-1:0] armed_d;

  // Entries on a held page, a cycle late
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      block_now[i] = 1'b0;
      for (int k = 0; k < PAGES; k++) begin
        if (rekey.page_valid[k] && (rekey.page_num[k] == e_line[i][SME_LINE_W-1:SME_PAGE_LINES_LOG2])) begin
          block_now[i] = e_gcm[i];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      block <= '0;
    end else begin
      block <= block_now;
    end
  end

  // A held entry goes again once its page has been seen queued and is gone. A caught
  // line saw its page queued when it was caught. An overflowing write may wait in the
  // overflow queue first, so it is armed only when its page shows up.
  assign retry = held & armed_q & ~block;

  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      held_d[i]  = held[i];
      armed_d[i] = armed_q[i];
      if (retry[i]) begin
        held_d[i]  = 1'b0;
        armed_d[i] = 1'b0;
      end else begin
        if (go[i] && block[i]) begin
          held_d[i]  = 1'b1;
          armed_d[i] = 1'b1;
        end
        for (int unsigned k = 0; k < 2; k++) begin
          if (ovf_valid[k] && (ovf_idx[k] == IDX_W'(i))) begin
            held_d[i] = 1'b1;
          end
        end
        if (held[i] && block[i]) begin
          armed_d[i] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held    <= '0;
      armed_q <= '0;
      keep    <= '0;
      ar_want <= '0;
    end else begin
      held    <= held_d;
      armed_q <= armed_d;
      for (int i = 0; i < NUM_TRK; i++) begin
        if (retry[i]) begin
          keep[i]    <= 1'b0;
          ar_want[i] <= !e_wr[i];
        end else begin
          if (rekey.release_valid && (rekey.release_entry == SME_TRK_IDX_W'(i))) begin
            keep[i] <= 1'b1;
          end
          if (pick_ar[i]) begin
            ar_want[i] <= 1'b0;
          end
        end
      end
    end
  end

  // Overflowing writes, in the order they overflowed, the pipeline's answer first when
  // both channels overflow in one clock. One that is already armed has its page queued
  // by another write, so it only waits.
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (2),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_ovf_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(ovf_valid),
      .push_idx  (ovf_idx),
      .pop_count (ovf_pop),
      .head      (ovf_head),
      .count     (ovf_count)
  );

  // The head goes through a register before the rekey unit, whose ready compares the line
  // against its queued pages. A write that no longer waits (armed or released) is dropped
  // there instead of at the head, and it stays at most one clock, so its entry cannot be
  // reused behind it. Only the register's load waits on the ready, so nothing is lost.
  // The live flag is kept as a flop of its own, set from the entry flags that this
  // clock leaves.
  assign out_live = out_live_q;
  assign out_free = !out_live || rekey.ovf_ready;
  assign ovf_pop = (ovf_count != '0) && out_free;
  assign out_valid_d = out_free ? (ovf_count != '0) : out_valid_q;
  assign out_idx_d = ovf_pop ? ovf_head[0] : out_idx_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
      out_live_q  <= 1'b0;
    end else begin
      out_valid_q <= out_valid_d;
      out_live_q  <= out_valid_d && held_d[out_idx_d] && !armed_d[out_idx_d];
    end
  end

  always_ff @(posedge clk) begin
    if (ovf_pop) begin
      out_idx_q   <= ovf_head[0];
      out_line_q  <= e_line[ovf_head[0]];
      out_keyid_q <= e_keyid[ovf_head[0]];
    end
  end

  assign rekey.ovf_valid = out_live;
  assign rekey.ovf_line  = out_line_q;
  assign rekey.ovf_keyid = out_keyid_q;
  assign rekey.ovf_entry = SME_TRK_IDX_W'(out_idx_q);

  // Drain of the page: nothing started on it may be left. A line counts as started once
  // it is past its link and hazard wait, and finished once its result is in the line
  // buffer and its counter work is over. Writes stay until their DRAM B.
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      busy_e[i] = e_valid[i] && e_gcm[i] && !held[i] && (e_line[i][SME_LINE_W-1:SME_PAGE_LINES_LOG2] == rekey.drain_page) &&
          (!(e_state[i] inside {SME_TST_LINK, SME_TST_HAZ, SME_TST_DONE, SME_TST_RSP}) ||
           g_pend[i]);
    end
    for (int k = 0; k < NUM_PWT; k++) begin
      busy_p[k] = p_valid[k] && (p_line[k][SME_LINE_W-1:SME_PAGE_LINES_LOG2] == rekey.drain_page);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rekey.quiet <= 1'b0;
    end else begin
      rekey.quiet <= rekey.drain_valid && !(|busy_e) && !(|busy_p);
    end
  end

  assign busy = |rekey.page_valid;

endmodule
