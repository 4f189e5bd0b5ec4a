// Error log entries of the tracker. A failed read keeps its entry, and a failed write
// its posted-write slot, until the entry's log record has been read out, so nothing
// is queued here that could be lost. One record leaves per clock, reads and writes
// taking turns, and a line that finishes while its record still waits is held back
// from the free list and released when the record goes.
module sme_trk_log
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    parameter  int unsigned NUM_TRK = 128,
    parameter  int unsigned NUM_PWT = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK),
    localparam int unsigned PWT_W   = $clog2(NUM_PWT)
) (
    input logic clk,
    input logic rst_n,

    // Failed reads and their entries
    input logic                     rd_fail_valid,
    input logic       [  IDX_W-1:0] rd_fail_idx,
    input logic                     rd_fail_poison,
    input logic                     tag_fail_valid,
    input logic       [  IDX_W-1:0] tag_fail_idx,
    input sme_line_t  [NUM_TRK-1:0] e_line,
    input sme_keyid_t [NUM_TRK-1:0] e_keyid,

    // Entries finishing, and those that may go to the free list
    input  logic [      1:0]            finish_valid,
    input  logic [      1:0][IDX_W-1:0] finish_idx,
    output logic [      1:0]            free_valid,
    output logic                        rd_release_valid,
    output logic [IDX_W-1:0]            rd_release_idx,

    // Failed writes and their posted-write slots
    input  logic                     wr_fail_valid,
    input  logic       [  PWT_W-1:0] wr_fail_slot,
    input  sme_line_t  [NUM_PWT-1:0] p_line,
    input  sme_keyid_t [NUM_PWT-1:0] p_keyid,
    output logic                     wr_release_valid,
    output logic       [  PWT_W-1:0] wr_release_slot,

    // Records for the registers
    output logic         log_valid,
    output sme_trk_log_t log_entry
);

  localparam int unsigned SEL_W = (IDX_W > PWT_W) ? IDX_W : PWT_W;

  logic           [NUM_TRK-1:0] rd_wait_q;
  sme_log_class_e [NUM_TRK-1:0] rd_class_q;
  logic           [NUM_TRK-1:0] rd_held_q;
  logic           [NUM_PWT-1:0] wr_wait_q;

  logic                         rd_any;
  logic                         wr_any;
  logic                         rd_take;
  logic                         wr_take;
  logic                         rd_pick_valid;
  logic           [NUM_TRK-1:0] rd_pick_onehot;
  logic           [  IDX_W-1:0] rd_pick_idx;
  logic                         wr_pick_valid;
  logic           [NUM_PWT-1:0] wr_pick_onehot;
  logic           [  PWT_W-1:0] wr_pick_idx;
  logic                         turn_q;

  logic                         sel_valid_q;
  logic                         sel_wr_q;
  logic           [  SEL_W-1:0] sel_idx_q;
  logic           [  IDX_W-1:0] sel_rd_idx;
  logic           [  PWT_W-1:0] sel_wr_slot;

  // Pickers, reads and writes in turn
  assign rd_take = rd_any && (turn_q || !wr_any);
  assign wr_take = wr_any && !rd_take;

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_rd_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rd_wait_q),
      .req_now    (rd_wait_q),
      .attr       ('0),
      .take       (rd_take),
      .pick_valid (rd_pick_valid),
      .pick_onehot(rd_pick_onehot),
      .pick_idx   (rd_pick_idx),
      // No attribute needed
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .any_q      (rd_any)
  );

  sme_trk_pick #(
      .N(NUM_PWT)
  ) u_wr_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (wr_wait_q),
      .req_now    (wr_wait_q),
      .attr       ('0),
      .take       (wr_take),
      .pick_valid (wr_pick_valid),
      .pick_onehot(wr_pick_onehot),
      .pick_idx   (wr_pick_idx),
      // No attribute needed
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .any_q      (wr_any)
  );

  // Finishing entries whose record still waits stay out of the free list
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      free_valid[k] = finish_valid[k] && !rd_wait_q[finish_idx[k]];
    end
  end

  // Waiting records and held entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_wait_q <= '0;
      rd_held_q <= '0;
      wr_wait_q <= '0;
      turn_q    <= 1'b0;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if ((rd_fail_valid && (rd_fail_idx == IDX_W'(i))) ||
            (tag_fail_valid && (tag_fail_idx == IDX_W'(i)))) begin
          rd_wait_q[i] <= 1'b1;
        end else if (rd_pick_onehot[i]) begin
          rd_wait_q[i] <= 1'b0;
        end
        for (int k = 0; k < 2; k++) begin
          if (finish_valid[k] && (finish_idx[k] == IDX_W'(i)) && rd_wait_q[i]) begin
            rd_held_q[i] <= 1'b1;
          end
        end
        if (rd_release_valid && (rd_release_idx == IDX_W'(i))) begin
          rd_held_q[i] <= 1'b0;
        end
      end
      for (int s = 0; s < NUM_PWT; s++) begin
        if (wr_fail_valid && (wr_fail_slot == PWT_W'(s))) begin
          wr_wait_q[s] <= 1'b1;
        end else if (wr_pick_onehot[s]) begin
          wr_wait_q[s] <= 1'b0;
        end
      end
      if (rd_pick_valid) begin
        turn_q <= 1'b0;
      end else if (wr_pick_valid) begin
        turn_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TRK; i++) begin
      if (rd_fail_valid && (rd_fail_idx == IDX_W'(i))) begin
        rd_class_q[i] <= rd_fail_poison ? SME_LOG_DATA_POISON : SME_LOG_DRAM_RDERR;
      end else if (tag_fail_valid && (tag_fail_idx == IDX_W'(i))) begin
        rd_class_q[i] <= SME_LOG_DATA_TAG;
      end
    end
  end

  // Picked record, read out one clock later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_valid_q <= 1'b0;
    end else begin
      sel_valid_q <= rd_pick_valid || wr_pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    sel_wr_q  <= wr_pick_valid;
    sel_idx_q <= wr_pick_valid ? SEL_W'(wr_pick_idx) : SEL_W'(rd_pick_idx);
  end

  assign sel_rd_idx = IDX_W'(sel_idx_q);
  assign sel_wr_slot = PWT_W'(sel_idx_q);

  // The entry or slot is released in the clock its fields are read, and can only be
  // written again two clocks later
  assign rd_release_valid = sel_valid_q && !sel_wr_q && rd_held_q[sel_rd_idx];
  assign rd_release_idx = sel_rd_idx;
  assign wr_release_valid = sel_valid_q && sel_wr_q;
  assign wr_release_slot = sel_wr_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_valid <= 1'b0;
    end else begin
      log_valid <= sel_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (sel_wr_q) begin
      log_entry.log_class <= SME_LOG_DRAM_WRERR;
      log_entry.line      <= p_line[sel_wr_slot];
      log_entry.keyid     <= p_keyid[sel_wr_slot];
    end else begin
      log_entry.log_class <= rd_class_q[sel_rd_idx];
      log_entry.line      <= e_line[sel_rd_idx];
      log_entry.keyid     <= e_keyid[sel_rd_idx];
    end
  end

endmodule
