// Assertions bound into both sme_axi_in_split instances
module sme_axi_in_split_chk
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              burst_valid,
    input logic              burst_ready,
    input sme_axi_in_burst_t burst,
    input logic              advance,
    input logic              cur_valid,
    input sme_axi_in_burst_t cur,
    input logic              cur_first,
    input logic              cur_last
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  sme_axi_in_burst_t                 taken;
  logic              [SME_LEN_W-1:0] index;
  sme_line_t                         expected;
  sme_wrap_t                         low;

  // The burst being cut and the index of the current line
  always_ff @(posedge clk) begin
    if (burst_valid && burst_ready) begin
      taken <= burst;
      index <= '0;
    end else if (advance) begin
      index <= index + 1'b1;
    end
  end

  // Line address of line number index. INCR counts up, WRAP stays in its aligned window.
  always_comb begin
    low = taken.line[SME_WRAP_W-1:0] + SME_WRAP_W'(index);
    if (taken.wrap_mask == '0) begin
      expected = taken.line + SME_LINE_W'(index);
    end else begin
      expected = {
        taken.line[SME_LINE_W-1:SME_WRAP_W],
        (taken.line[SME_WRAP_W-1:0] & ~taken.wrap_mask) | (low & taken.wrap_mask)
      };
    end
  end

  // Bursts come shaped as sme_axi_in_decode makes them, and lines are taken only while
  // one is present
  a_split_burst_shape :
  assert property (burst_valid && burst.wrap_mask != '0 |->
      burst.wrap_mask inside {4'd1, 4'd3, 4'd7, 4'd15} && burst.len == SME_LEN_W'(burst.wrap_mask));
  a_split_advance_valid :
  assert property (advance |-> cur_valid);

  // Line count: exactly len + 1 lines, the next burst only after the last
  a_split_line_count :
  assert property (cur_valid |-> index <= taken.len && cur.len == taken.len - index
      && cur_first == (index == '0) && cur_last == (index == taken.len)
      && burst_ready == (advance && cur_last));

  // Line addresses and the fields carried along
  a_split_line_address :
  assert property (cur_valid |-> cur.line == expected && cur.wrap_mask == taken.wrap_mask
      && cur.id == taken.id && cur.keyid == taken.keyid && cur.mode == taken.mode
      && cur.reject == taken.reject);

endmodule

bind sme_axi_in_split sme_axi_in_split_chk u_split_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .burst_valid(burst_valid),
    .burst_ready(burst_ready),
    .burst      (burst),
    .advance    (advance),
    .cur_valid  (cur_valid),
    .cur        (cur),
    .cur_first  (cur_first),
    .cur_last   (cur_last)
);
