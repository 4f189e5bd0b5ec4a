// Cuts checked bursts into lines, loading the next burst as the last line goes
module sme_axi_in_split
  import sme_axi_in_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              burst_valid,
    output logic              burst_ready,
    input  sme_axi_in_burst_t burst,
    input  logic              advance,
    output logic              cur_valid,
    output sme_axi_in_burst_t cur,
    output logic              cur_first,
    output logic              cur_last
);

  logic finish;
  logic load;

  // cur.len counts the lines still to go after this one
  assign cur_last    = (cur.len == '0);
  assign finish      = advance && cur_last;
  assign burst_ready = !cur_valid || finish;
  assign load        = burst_valid && burst_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_valid <= 1'b0;
    end else if (burst_ready) begin
      cur_valid <= burst_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      cur       <= burst;
      cur_first <= 1'b1;
    end else if (advance) begin
      cur.line  <= sme_axi_in_next_line(cur.line, cur.wrap_mask);
      cur.len   <= cur.len - 1'b1;
      cur_first <= 1'b0;
    end
  end

endmodule
