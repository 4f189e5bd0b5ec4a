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
    output logic                   acc_space,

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
  assign acc_space     = (count_q != CNT_W'(NUM_BQ)) || open_q;
  assign open_new      = acc_valid && acc_first;
  assign acc_slot      = open_new ? tail_q : prev_slot(tail_q);

  assign b_valid       = (count_q != '0) && closed_q[head_q] && (lines_q[head_q] == '0);
  assign b_id          = id_q[head_q];
  assign b_resp        = err_q[head_q] ? SME_RESP_SLVERR : SME_RESP_OKAY;
  assign pop           = b_valid && b_ready;

  assign sent_valid    = pop;
  assign sent_slot     = head_q;

  // An error that comes while its B is offered is only logged, so the B holds still
  assign dram_err_take = dram_err_valid && !(b_valid && (dram_err_slot == head_q));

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
      if (pop) begin
        head_q <= next_slot(head_q);
      end
      count_q <= count_q + CNT_W'(open_new) - CNT_W'(pop);
      if (acc_valid) begin
        open_q <= !acc_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      closed_q <= '0;
      lines_q  <= '0;
      err_q    <= '0;
    end else begin
      for (int s = 0; s < NUM_BQ; s++) begin
        logic               here;
        logic [LINES_W-1:0] lines;
        logic               failed;
        here  = acc_valid && (acc_slot == BQ_W'(s));
        lines = (open_new && here) ? '0 : lines_q[s];
        lines = lines + LINES_W'(here && acc_alloc);
        lines = lines - LINES_W'(post_valid && (post_slot == BQ_W'(s)));
        lines = lines - LINES_W'(fail_valid && (fail_slot == BQ_W'(s)));
        lines_q[s] <= lines;
        failed = (fail_valid && (fail_slot == BQ_W'(s))) ||
                 (dram_err_take && (dram_err_slot == BQ_W'(s)));
        if (here) begin
          closed_q[s] <= acc_last;
          err_q[s]    <= (open_new ? 1'b0 : err_q[s]) || acc_err || failed;
        end else if (failed) begin
          err_q[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (open_new) begin
      id_q[tail_q] <= acc_axi_id;
    end
  end

endmodule
