// Error log of the walker: failed MAC fills, eviction walks that failed twice, failing
// demand walks and failed metadata write-backs, one entry per clock in that order
module sme_walk_log
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic           walk_valid,
    output logic           walk_ready,
    input  sme_log_class_e walk_class,
    input  sme_line_t      walk_line,
    input  logic           mac_valid,
    input  sme_line_t      mac_line,
    input  logic           mac_read_error,
    input  logic           evict_valid,
    output logic           evict_ready,
    input  sme_line_t      evict_line,
    input  logic           wrerr_valid,
    output logic           wrerr_ready,
    input  sme_line_t      wrerr_line,

    sme_log_if.src log
);

  localparam int unsigned LOG_W = SME_LINE_W + 4;

  logic             lq_walk_valid;
  logic [LOG_W-1:0] lq_walk_data;
  logic             lq_mac_valid;
  logic [LOG_W-1:0] lq_mac_data;
  logic             lq_ev_valid;
  logic [LOG_W-1:0] lq_ev_data;
  logic             lq_walk_pop;
  logic             lq_mac_pop;
  logic             lq_ev_pop;

  // A failed MAC fill comes a clock after its DRAM response and cannot wait. Its queue
  // is served first, so it never holds more than one entry. The walks wait for room.
  /* verilator lint_off PINCONNECTEMPTY */
  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(2)
  ) u_log_mac (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mac_valid),
      .in_ready (),
      .in_data  ({mac_read_error ? SME_LOG_DRAM_RDERR : SME_LOG_META_POISON, mac_line}),
      .out_valid(lq_mac_valid),
      .out_ready(lq_mac_pop),
      .out_data (lq_mac_data),
      .count    ()
  );

  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(2)
  ) u_log_ev (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evict_valid),
      .in_ready (evict_ready),
      .in_data  ({SME_LOG_EVICT_FAIL, evict_line}),
      .out_valid(lq_ev_valid),
      .out_ready(lq_ev_pop),
      .out_data (lq_ev_data),
      .count    ()
  );

  sme_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(4)
  ) u_log_walk (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (walk_valid),
      .in_ready (walk_ready),
      .in_data  ({walk_class, walk_line}),
      .out_valid(lq_walk_valid),
      .out_ready(lq_walk_pop),
      .out_data (lq_walk_data),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Output order
  assign lq_mac_pop  = lq_mac_valid;
  assign lq_ev_pop   = lq_ev_valid && !lq_mac_valid;
  assign lq_walk_pop = lq_walk_valid && !lq_mac_valid && !lq_ev_valid;

  // Failed write-backs wait in the cache, which holds their lines until taken
  assign wrerr_ready = !lq_mac_valid && !lq_ev_valid && !lq_walk_valid;

  logic [LOG_W-1:0] log_data;
  always_comb begin
    if (lq_mac_valid) log_data = lq_mac_data;
    else if (lq_ev_valid) log_data = lq_ev_data;
    else if (lq_walk_valid) log_data = lq_walk_data;
    else log_data = {SME_LOG_META_WRERR, wrerr_line};
  end
  assign log.valid = lq_mac_pop || lq_ev_pop || lq_walk_pop || (wrerr_valid && wrerr_ready);
  assign log.log_class = sme_log_class_e'(log_data[SME_LINE_W+:4]);
  assign log.line = log_data[SME_LINE_W-1:0];
  assign log.keyid = '0;

endmodule
