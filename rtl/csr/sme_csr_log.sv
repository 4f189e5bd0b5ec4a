// Error log queue. Every source may add one entry per cycle, and entries of one cycle go in
// source order: slave port, tracker, metadata.
module sme_csr_log
  import sme_pkg::*;
#(
    localparam int unsigned DEPTH   = 16,
    localparam int unsigned LOST_W  = 16,
    localparam int unsigned PTR_W   = $clog2(DEPTH),
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
           sme_log_if.dst                log_in,
           sme_log_if.dst                log_trk,
           sme_log_if.dst                log_meta,
    input  logic                         pop,
    output logic                         head_valid,
    output sme_log_class_e               head_class,
    output sme_line_t                    head_line,
    output sme_keyid_t                   head_keyid,
    output logic           [COUNT_W-1:0] count,
    output logic           [ LOST_W-1:0] lost_count,
    output logic                         added,
    output logic                         lost
);

  localparam int unsigned SOURCES = 3;
  localparam int unsigned SLOT_W = $clog2(SOURCES + 1);

  typedef struct packed {
    sme_log_class_e log_class;
    sme_line_t      line;
    sme_keyid_t     keyid;
  } sme_log_entry_t;

  sme_log_entry_t               mem      [  DEPTH];
  logic           [  PTR_W-1:0] wr_ptr;
  logic           [  PTR_W-1:0] rd_ptr;
  sme_log_entry_t               entry    [SOURCES];
  logic           [SOURCES-1:0] valid;
  logic           [ SLOT_W-1:0] position [SOURCES];
  logic           [SOURCES-1:0] write;
  logic           [ SLOT_W-1:0] written;
  logic           [ SLOT_W-1:0] lost_now;
  logic           [COUNT_W-1:0] space;
  logic                         do_pop;
  logic           [   LOST_W:0] lost_sum;

  assign valid = {log_meta.valid, log_trk.valid, log_in.valid};
  assign entry[0] = '{log_class: log_in.log_class, line: log_in.line, keyid: log_in.keyid};
  assign entry[1] = '{log_class: log_trk.log_class, line: log_trk.line, keyid: log_trk.keyid};
  assign entry[2] = '{log_class: log_meta.log_class, line: log_meta.line, keyid: log_meta.keyid};

  // A pop in the same cycle does not make room, to keep the full test off the APB path
  assign space = COUNT_W'(DEPTH) - count;
  assign do_pop = pop && head_valid;

  // Arrival order: each entry goes behind the valid entries of earlier sources
  always_comb begin
    written  = '0;
    lost_now = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      position[source] = written;
      write[source] = valid[source] && (COUNT_W'(written) < space);
      written = written + SLOT_W'(write[source]);
      lost_now = lost_now + SLOT_W'(valid[source] && !write[source]);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned source = 0; source < SOURCES; source++) begin
      if (write[source]) begin
        mem[wr_ptr+PTR_W'(position[source])] <= entry[source];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      count      <= '0;
      lost_count <= '0;
    end else begin
      wr_ptr     <= wr_ptr + PTR_W'(written);
      rd_ptr     <= rd_ptr + PTR_W'(do_pop);
      count      <= count + COUNT_W'(written) - COUNT_W'(do_pop);
      lost_count <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  assign lost_sum   = (LOST_W + 1)'(lost_count) + (LOST_W + 1)'(lost_now);

  assign added      = (written != '0);
  assign lost       = (lost_now != '0);

  assign head_valid = (count != '0);
  assign head_class = mem[rd_ptr].log_class;
  assign head_line  = mem[rd_ptr].line;
  assign head_keyid = mem[rd_ptr].keyid;

endmodule
