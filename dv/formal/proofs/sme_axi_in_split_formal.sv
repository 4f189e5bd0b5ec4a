// Formal harness of sme_axi_in_split
module sme_axi_in_split_formal
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
    input logic              burst_valid,
    input sme_axi_in_burst_t burst,
    input logic              advance
);

  logic              burst_ready;
  logic              cur_valid;
  sme_axi_in_burst_t cur;
  logic              cur_first;
  logic              cur_last;

  sme_axi_in_split u_split (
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

  logic                              started = 1'b0;
  sme_axi_in_burst_t                 taken;
  logic              [SME_LEN_W-1:0] index;
  sme_line_t                         expected;
  sme_wrap_t                         low;

  // Start from reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Bursts as sme_axi_in_decode shapes them, and a line taken only while one is present
  always_comb begin
    if (burst.wrap_mask != '0) begin
      assume (burst.wrap_mask inside {4'd1, 4'd3, 4'd7, 4'd15});
      assume (burst.len == SME_LEN_W'(burst.wrap_mask));
    end
    if (!cur_valid) assume (!advance);
  end

  // The burst being cut and the index of the current line
  always_ff @(posedge clk) begin
    started <= 1'b1;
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

  always_comb begin
    if (started && rst_n && cur_valid) begin
      // Induction helper
      if (taken.wrap_mask != '0) begin
        assert (taken.wrap_mask inside {4'd1, 4'd3, 4'd7, 4'd15});
        assert (taken.len == SME_LEN_W'(taken.wrap_mask));
      end

      // Line count: exactly len + 1 lines, the next burst only after the last
      assert (index <= taken.len);
      assert (cur.len == taken.len - index);
      assert (cur_first == (index == '0));
      assert (cur_last == (index == taken.len));
      assert (burst_ready == (advance && cur_last));

      // Line addresses and the fields carried along
      assert (cur.line == expected);
      assert (cur.wrap_mask == taken.wrap_mask);
      assert (cur.id == taken.id);
      assert (cur.keyid == taken.keyid);
      assert (cur.mode == taken.mode);
      assert (cur.reject == taken.reject);
    end
    if (started && rst_n && !cur_valid) assert (burst_ready);
  end

endmodule
