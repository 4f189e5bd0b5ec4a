// Age queue of the counter requests. GCM entries join it at allocation, and its head,
// which sits in flops, is the oldest entry that has not yet asked for its counter. The
// head leaves once the caller sends its request, or at once if it has passed its link
// without needing a counter (a line behind an older one, or on a held page); such an
// entry asks later, outside the queue, when it is woken or released.
module sme_trk_ageq #(
    parameter  int unsigned NUM_TRK = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK),
    localparam int unsigned CNT_W   = $clog2(NUM_TRK + 1)
) (
    input logic clk,
    input logic rst_n,

    // Allocations, older first
    input logic [1:0]            push_valid,
    input logic [1:0][IDX_W-1:0] push_idx,

    // Entries that want their counter now, and those still waiting for their link
    input logic [NUM_TRK-1:0] need,
    input logic [NUM_TRK-1:0] young,

    // Head request sent this clock
    input logic issue,

    output logic [  IDX_W-1:0] head_idx,
    output logic               head_go,
    output logic [NUM_TRK-1:0] queued
);

  logic head_valid;
  logic [0:0][IDX_W-1:0] ring_head;
  logic [CNT_W-1:0] ring_count;
  logic head_skip;
  logic head_pop;
  logic refill;

  // Indices behind the head
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (2),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_idx  (push_idx),
      .pop_count (refill),
      .head      (ring_head),
      .count     (ring_count)
  );

  // Head rule
  assign head_go   = head_valid && need[head_idx];
  assign head_skip = head_valid && !need[head_idx] && !young[head_idx];
  assign head_pop  = issue || head_skip;
  assign refill    = (!head_valid || head_pop) && (ring_count != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
    end else begin
      head_valid <= refill || (head_valid && !head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (refill) begin
      head_idx <= ring_head[0];
    end
  end

  // Entries in the queue, head included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queued <= '0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if ((push_valid[0] && (push_idx[0] == IDX_W'(i))) ||
            (push_valid[1] && (push_idx[1] == IDX_W'(i)))) begin
          queued[i] <= 1'b1;
        end else if (head_pop && (head_idx == IDX_W'(i))) begin
          queued[i] <= 1'b0;
        end
      end
    end
  end

endmodule
