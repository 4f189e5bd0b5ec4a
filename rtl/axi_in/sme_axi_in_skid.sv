// Two-entry register slice whose output and in_ready come straight from flops. The ready
// opens a clock after enable rises.
module sme_axi_in_skid #(
    parameter type ENTRY_T = logic
) (
    input  logic   clk,
    input  logic   rst_n,
    input  logic   enable,
    input  logic   in_valid,
    output logic   in_ready,
    input  ENTRY_T in_data,
    output logic   out_valid,
    input  logic   out_ready,
    output ENTRY_T out_data,
    output logic   spare_valid,
    output ENTRY_T spare_data
);

  logic push;
  logic main_free;
  logic spare_next;

  assign push       = in_valid && in_ready;
  assign main_free  = !out_valid || out_ready;
  assign spare_next = !main_free && (spare_valid || push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid   <= 1'b0;
      spare_valid <= 1'b0;
      in_ready    <= 1'b0;
    end else begin
      if (main_free) begin
        out_valid <= spare_valid || push;
      end
      spare_valid <= spare_next;
      in_ready    <= enable && !spare_next;
    end
  end

  always_ff @(posedge clk) begin
    if (main_free) begin
      out_data <= spare_valid ? spare_data : in_data;
    end
    if (!main_free && push) begin
      spare_data <= in_data;
    end
  end

endmodule
