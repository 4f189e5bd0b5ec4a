// Error log queue. Both sources may add an entry in the same cycle, the slave port's first.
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

  typedef struct packed {
    sme_log_class_e log_class;
    sme_line_t      line;
    sme_keyid_t     keyid;
  } sme_log_entry_t;

  sme_log_entry_t               mem          [DEPTH];
  logic           [  PTR_W-1:0] wr_ptr;
  logic           [  PTR_W-1:0] rd_ptr;
  logic           [  PTR_W-1:0] second_ptr;
  sme_log_entry_t               in_entry;
  sme_log_entry_t               trk_entry;
  sme_log_entry_t               first_entry;
  logic                         first_valid;
  logic                         second_valid;
  logic           [COUNT_W-1:0] space;
  logic                         write_first;
  logic                         write_second;
  logic           [        1:0] lost_now;
  logic                         do_pop;
  logic           [   LOST_W:0] lost_sum;

  assign in_entry     = '{log_class: log_in.log_class, line: log_in.line, keyid: log_in.keyid};
  assign trk_entry    = '{log_class: log_trk.log_class, line: log_trk.line, keyid: log_trk.keyid};

  // Arrival order
  assign first_valid  = log_in.valid || log_trk.valid;
  assign first_entry  = log_in.valid ? in_entry : trk_entry;
  assign second_valid = log_in.valid && log_trk.valid;

  // A pop in the same cycle does not make room, to keep the full test off the APB path
  assign space        = COUNT_W'(DEPTH) - count;
  assign write_first  = first_valid && (space != '0);
  assign write_second = second_valid && (space[COUNT_W-1:1] != '0);
  assign lost_now     = 2'(first_valid && !write_first) + 2'(second_valid && !write_second);
  assign do_pop       = pop && head_valid;
  assign second_ptr   = wr_ptr + 1'b1;

  always_ff @(posedge clk) begin
    if (write_first) begin
      mem[wr_ptr] <= first_entry;
    end
    if (write_second) begin
      mem[second_ptr] <= trk_entry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      count      <= '0;
      lost_count <= '0;
    end else begin
      wr_ptr     <= wr_ptr + PTR_W'(write_first) + PTR_W'(write_second);
      rd_ptr     <= rd_ptr + PTR_W'(do_pop);
      count      <= count + COUNT_W'(write_first) + COUNT_W'(write_second) - COUNT_W'(do_pop);
      lost_count <= lost_sum[LOST_W] ? '1 : lost_sum[LOST_W-1:0];
    end
  end

  assign lost_sum   = (LOST_W + 1)'(lost_count) + (LOST_W + 1)'(lost_now);

  assign added      = write_first;
  assign lost       = (lost_now != '0);

  assign head_valid = (count != '0);
  assign head_class = mem[rd_ptr].log_class;
  assign head_line  = mem[rd_ptr].line;
  assign head_keyid = mem[rd_ptr].keyid;

endmodule
