// Write bursts waiting for their B, in acceptance order. Each slot counts the lines
// of its burst that are still in the tracker and collects their errors, including
// DRAM write errors of posted lines that come back before the B is offered. The head
// answers once its last line has arrived and the count is zero.
module sme_trk_bq
  import sme_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_BQ = 64,
    localparam int unsigned BQ_W = $clog2(NUM_BQ)
) (
    input logic clk,
    input logic rst_n,

    // Write line accepted
    input  logic                   acc_valid,
    input  logic                   acc_first,
    input  logic                   acc_last,
    input  sme_axi_id_t            acc_axi_id,
    input  logic                   acc_err,
    input  logic                   acc_alloc,
    output logic        [BQ_W-1:0] acc_slot,
    output logic                   acc_space_next,

    // Lines leaving the tracker
    input logic            post_valid,
    input logic [BQ_W-1:0] post_slot,
    input logic            fail_valid,
    input logic [BQ_W-1:0] fail_slot,

    // DRAM write error of a posted line
    input logic            dram_err_valid,
    input logic [BQ_W-1:0] dram_err_slot,

    // B towards the slave port
    output logic                   b_valid,
    input  logic                   b_ready,
    output sme_axi_id_t            b_id,
    output sme_resp_e              b_resp,
    output logic                   sent_valid,
    output logic        [BQ_W-1:0] sent_slot
);

  localparam int unsigned LINES_W = $clog2(NUM_TRK + 1);
  localparam int unsigned CNT_W = $clog2(NUM_BQ + 1);

  sme_axi_id_t [NUM_BQ-1:0] id_q;
  logic [NUM_BQ-1:0][LINES_W-1:0] lines_q;
  logic [NUM_BQ-1:0] err_q;
  logic [NUM_BQ-1:0] closed_q;
  logic [NUM_BQ-1:0][LINES_W-1:0] lines_d;
  logic [NUM_BQ-1:0] err_d;
  logic [NUM_BQ-1:0] closed_d;
  logic [BQ_W-1:0] head_d;
  logic [CNT_W-1:0] count_d;
  logic open_d;
  logic b_valid_q;
  sme_axi_id_t b_id_q;
  logic b_err_q;
  logic [BQ_W-1:0] head_q;
  logic [BQ_W-1:0] tail_q;
  logic [CNT_W-1:0] count_q;
  logic open_q;
  logic open_new;
  logic pop;
  logic dram_err_take;

  function automatic logic [BQ_W-1:0] next_slot(logic [BQ_W-1:0] slot);
    return (slot == BQ_W'(NUM_BQ - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [BQ_W-1:0] prev_slot(logic [BQ_W-1:0] slot);
    return (slot == '0) ? BQ_W'(NUM_BQ - 1) : slot - 1'b1;
  endfunction

  // A burst's lines arrive back to back, so only the youngest burst can be open
  assign open_new       = acc_valid && acc_first;
  assign acc_slot       = open_new ? tail_q : prev_slot(tail_q);
  assign head_d         = pop ? next_slot(head_q) : head_q;
  assign count_d        = count_q + CNT_W'(open_new) - CNT_W'(pop);
  assign open_d         = acc_valid ? !acc_last : open_q;
  assign acc_space_next = (count_d != CNT_W'(NUM_BQ)) || open_d;

  // The B is offered from flops, set from the head that this clock leaves
  assign b_valid        = b_valid_q;
  assign b_id           = b_id_q;
  assign b_resp         = b_err_q ? SME_RESP_SLVERR : SME_RESP_OKAY;
  assign pop            = b_valid && b_ready;

  assign sent_valid     = pop;
  assign sent_slot      = head_q;

  // An error that comes while its B is offered is only logged, so the B holds still
  assign dram_err_take  = dram_err_valid && !(b_valid && (dram_err_slot == head_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      open_q  <= 1'b0;
    end else begin
      if (open_new) begin
        tail_q <= next_slot(tail_q);
      end
      head_q  <= head_d;
      count_q <= count_d;
      open_q  <= open_d;
    end
  end

  always_comb begin
    for (int s = 0; s < NUM_BQ; s++) begin
      logic               here;
      logic [LINES_W-1:0] lines;
      logic               failed;
      here = acc_valid && (acc_slot == BQ_W'(s));
      lines = (open_new && here) ? '0 : lines_q[s];
      lines = lines + LINES_W'(here && acc_alloc);
      lines = lines - LINES_W'(post_valid && (post_slot == BQ_W'(s)));
      lines = lines - LINES_W'(fail_valid && (fail_slot == BQ_W'(s)));
      lines_d[s] = lines;
      failed = (fail_valid && (fail_slot == BQ_W'(s))) ||
               (dram_err_take && (dram_err_slot == BQ_W'(s)));
      closed_d[s] = closed_q[s];
      err_d[s] = err_q[s];
      if (here) begin
        closed_d[s] = acc_last;
        err_d[s]    = (open_new ? 1'b0 : err_q[s]) || acc_err || failed;
      end else if (failed) begin
        err_d[s] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q  <= '0;
      lines_q   <= '0;
      err_q     <= '0;
      b_valid_q <= 1'b0;
    end else begin
      closed_q  <= closed_d;
      lines_q   <= lines_d;
      err_q     <= err_d;
      b_valid_q <= (count_d != '0) && closed_d[head_d] && (lines_d[head_d] == '0);
    end
  end

  // A burst opened in this clock may already be the next head
  always_ff @(posedge clk) begin
    b_err_q <= err_d[head_d];
    b_id_q  <= (open_new && (tail_q == head_d)) ? acc_axi_id : id_q[head_d];
  end

  always_ff @(posedge clk) begin
    if (open_new) begin
      id_q[tail_q] <= acc_axi_id;
    end
  end

endmodule
