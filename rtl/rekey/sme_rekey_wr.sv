// Line writer of the rekey unit. Each AES grant reserves one slot of a small ring for a group of
// four lines. The masks land in the slot 16 cycles later, are folded with the hash into tags,
// and the lines leave for DRAM one per clock in grant order. DRAM B responses are counted, so
// the unit knows when every line it wrote has landed and whether any failed.
module sme_rekey_wr
  import sme_pkg::*;
#(
    parameter int unsigned COUNT_W = 23
) (
    input logic clk,
    input logic rst_n,

    // Group granted on the AES lanes, first line of four
    input logic      issue,
    input sme_line_t issue_line,

    // AES results of the oldest group in flight
    input logic                                   result_valid,
    input logic [SME_LINE_BLOCKS*SME_BLOCK_W-1:0] result_data,
    input logic [                  SME_TAG_W-1:0] hash_tag,

    // Room for another group, all lines written and acknowledged, some B was an error
    output logic room,
    output logic idle,
    output logic write_error,
    input  logic clear_error,

    sme_dram_if.client dram
);

  localparam int unsigned GROUPS = 8;
  localparam int unsigned PTR_W = $clog2(GROUPS);
  localparam int unsigned OCC_W = $clog2(GROUPS + 1);
  localparam int unsigned LINE_SEL_W = $clog2(SME_LINE_BLOCKS);

  // Ring of line groups
  sme_line_t                                      slot_line   [GROUPS];
  logic      [SME_LINE_BLOCKS-1:0][SME_TAG_W-1:0] slot_tag    [GROUPS];
  logic      [         GROUPS-1:0]                slot_ready;
  logic      [          PTR_W-1:0]                issue_ptr;
  logic      [          PTR_W-1:0]                result_ptr;
  logic      [          PTR_W-1:0]                write_ptr;
  logic      [          OCC_W-1:0]                occupancy;
  logic      [     LINE_SEL_W-1:0]                line_sel;

  // DRAM side
  logic                                           write_taken;
  logic                                           group_done;
  logic      [        COUNT_W-1:0]                outstanding;
  logic                                           error_q;

  assign room = (occupancy != OCC_W'(GROUPS));
  assign write_taken = dram.w_valid && dram.w_ready;
  assign group_done = write_taken && (line_sel == LINE_SEL_W'(SME_LINE_BLOCKS - 1));

  // Slot contents
  always_ff @(posedge clk) begin
    if (issue) begin
      slot_line[issue_ptr] <= issue_line;
    end
    if (result_valid) begin
      for (int unsigned block = 0; block < SME_LINE_BLOCKS; block++) begin
        slot_tag[result_ptr][block] <= result_data[block*SME_BLOCK_W+:SME_TAG_W] ^ hash_tag;
      end
    end
  end

  // Pointers and occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_ready <= '0;
      issue_ptr  <= '0;
      result_ptr <= '0;
      write_ptr  <= '0;
      occupancy  <= '0;
      line_sel   <= '0;
    end else begin
      if (issue) begin
        issue_ptr <= issue_ptr + 1'b1;
      end
      if (result_valid) begin
        result_ptr <= result_ptr + 1'b1;
        slot_ready[result_ptr] <= 1'b1;
      end
      if (write_taken) begin
        line_sel <= line_sel + 1'b1;
      end
      if (group_done) begin
        write_ptr <= write_ptr + 1'b1;
        slot_ready[write_ptr] <= 1'b0;
      end
      occupancy <= occupancy + OCC_W'(issue) - OCC_W'(group_done);
    end
  end

  // Line write, zero content and the tag
  assign dram.w_valid  = slot_ready[write_ptr];
  assign dram.w_line   = {slot_line[write_ptr][SME_LINE_W-1:LINE_SEL_W], line_sel};
  assign dram.w_data   = {slot_tag[write_ptr][line_sel], SME_META_TAG_LSB'(0)};
  assign dram.w_strb   = '1;
  assign dram.w_poison = 1'b0;
  assign dram.w_idx    = sme_dram_idx_t'(write_ptr);

  // No reads yet
  assign dram.ar_valid = 1'b0;
  assign dram.ar_idx   = '0;
  assign dram.ar_line  = '0;

  // B accounting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      error_q     <= 1'b0;
    end else begin
      outstanding <= outstanding + COUNT_W'(write_taken) - COUNT_W'(dram.b_valid);
      if (clear_error) begin
        error_q <= 1'b0;
      end else if (dram.b_valid && (dram.b_resp != SME_RESP_OKAY)) begin
        error_q <= 1'b1;
      end
    end
  end

  assign idle = (occupancy == '0) && (outstanding == '0);
  assign write_error = error_q;

endmodule
