// Posted-write table. A write line takes a slot when its data is handed to DRAM and
// keeps its line until the DRAM B, so later requests to that line still wait on it.
// The slot is the write's DRAM index, and its forward link wakes the next request.
// A slot whose B failed goes back to the free list only once its log record is out,
// and the failure is passed to the burst's B slot while that B has not been sent.
module sme_trk_pwt
  import sme_pkg::*;
#(
    parameter  int unsigned NUM_TRK = 128,
    parameter  int unsigned NUM_PWT = 128,
    parameter  int unsigned NUM_BQ  = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK),
    localparam int unsigned PWT_W   = $clog2(NUM_PWT),
    localparam int unsigned BQ_W    = $clog2(NUM_BQ)
) (
    input logic clk,
    input logic rst_n,

    // Free slot for the next post
    output logic             slot_avail,
    output logic [PWT_W-1:0] slot_idx,

    // Post
    input logic                   post_valid,
    input sme_line_t              post_line,
    input sme_keyid_t             post_keyid,
    input logic                   post_succ_valid,
    input logic       [IDX_W-1:0] post_succ,
    input logic       [ BQ_W-1:0] post_bq,

    // Links from new requests
    input logic [NUM_PWT-1:0] lpred_rd,
    input logic [  IDX_W-1:0] rd_idx,
    input logic [NUM_PWT-1:0] lpred_wr,
    input logic [  IDX_W-1:0] wr_idx,

    // DRAM B
    input logic          b_valid,
    input sme_dram_idx_t b_idx,
    input sme_resp_e     b_resp,

    // B of a burst sent to the slave port
    input logic            sent_valid,
    input logic [BQ_W-1:0] sent_slot,

    // Slot held for its log record until released
    input logic             release_valid,
    input logic [PWT_W-1:0] release_slot,

    output logic       [NUM_PWT-1:0] p_valid,
    output sme_line_t  [NUM_PWT-1:0] p_line,
    output sme_keyid_t [NUM_PWT-1:0] p_keyid,
    output logic       [NUM_PWT-1:0] p_has_succ,
    output logic       [NUM_PWT-1:0] fin_now,
    output logic                     wake_valid,
    output logic       [  IDX_W-1:0] wake_idx,
    output logic                     fail_valid,
    output logic       [  PWT_W-1:0] fail_slot,
    output logic                     bq_err_valid,
    output logic       [   BQ_W-1:0] bq_err_slot
);

  localparam int unsigned CNT_W = $clog2(NUM_PWT + 1);

  logic [NUM_PWT-1:0][IDX_W-1:0] succ_q;
  logic [NUM_PWT-1:0][ BQ_W-1:0] bq_q;
  logic [NUM_PWT-1:0]            bq_live_q;
  logic [  CNT_W-1:0]            free_count;
  logic [        0:0][PWT_W-1:0] free_head;

  logic                          b1_valid;
  logic [  PWT_W-1:0]            b1_slot;
  logic                          b1_err;

  // Free slots
  sme_trk_idxq #(
      .DEPTH     (NUM_PWT),
      .PUSH      (2),
      .POP       (1),
      .RESET_FULL(1'b1)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid({release_valid, b1_valid && !b1_err}),
      .push_idx  ({release_slot, b1_slot}),
      .pop_count (post_valid),
      .head      (free_head),
      .count     (free_count)
  );

  assign slot_avail = (free_count != '0);
  assign slot_idx   = free_head[0];

  // DRAM B, one cycle after it arrives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b1_valid <= 1'b0;
    end else begin
      b1_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    b1_slot <= PWT_W'(b_idx);
    b1_err  <= (b_resp != SME_RESP_OKAY);
  end

  always_comb begin
    fin_now = '0;
    if (b1_valid) begin
      fin_now[b1_slot] = 1'b1;
    end
  end

  assign wake_valid = b1_valid && p_has_succ[b1_slot];
  assign wake_idx = succ_q[b1_slot];
  assign fail_valid = b1_valid && b1_err;
  assign fail_slot = b1_slot;

  // Burst of the failed line. The B queue itself ignores an error for the B it offers.
  assign bq_err_valid = fail_valid && bq_live_q[b1_slot];
  assign bq_err_slot = bq_q[b1_slot];

  // Slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid    <= '0;
      p_has_succ <= '0;
    end else begin
      for (int s = 0; s < NUM_PWT; s++) begin
        if (post_valid && (slot_idx == PWT_W'(s))) begin
          p_valid[s]    <= 1'b1;
          p_has_succ[s] <= post_succ_valid;
        end else if (b1_valid && (b1_slot == PWT_W'(s))) begin
          p_valid[s]    <= 1'b0;
          p_has_succ[s] <= 1'b0;
        end else if (lpred_rd[s] || lpred_wr[s]) begin
          p_has_succ[s] <= 1'b1;
        end
      end
    end
  end

  // A slot stops pointing at its burst once that B has been sent, because the B slot
  // is then reused by a later burst
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_live_q <= '0;
    end else begin
      for (int s = 0; s < NUM_PWT; s++) begin
        if (post_valid && (slot_idx == PWT_W'(s))) begin
          bq_live_q[s] <= 1'b1;
        end else if (sent_valid && (bq_q[s] == sent_slot)) begin
          bq_live_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_PWT; s++) begin
      if (post_valid && (slot_idx == PWT_W'(s))) begin
        bq_q[s]    <= post_bq;
        p_line[s]  <= post_line;
        p_keyid[s] <= post_keyid;
        succ_q[s]  <= post_succ;
      end else if (lpred_rd[s]) begin
        succ_q[s] <= rd_idx;
      end else if (lpred_wr[s]) begin
        succ_q[s] <= wr_idx;
      end
    end
  end

endmodule
