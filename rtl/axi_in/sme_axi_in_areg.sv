// Two-entry input register of an address channel. It takes a burst whenever it has room,
// so AxREADY comes from its own state. A burst taken while its key ID is held is marked
// and waits at the head; the mark clears in the first clock that hold no longer applies,
// and from then on the burst counts as accepted. in_ready is a flop that opens a clock
// after enable rises.
module sme_axi_in_areg
  import sme_pkg::*;
  import sme_axi_in_pkg::*;
(
    input  logic             clk,
    input  logic             rst_n,
    input  logic             enable,
    input  logic             in_valid,
    output logic             in_ready,
    input  sme_axi_in_addr_t in_data,
    input  logic             in_held,
    input  logic             hold_valid,
    input  sme_keyid_t       hold_keyid,
    output logic             out_valid,
    input  logic             out_ready,
    output sme_axi_in_addr_t out_data,
    output logic             head_valid,
    output logic             head_held,
    output logic             spare_valid,
    output sme_axi_in_addr_t spare_data,
    output logic             spare_held
);

  logic push;
  logic pop;
  logic main_free;
  logic head_match;
  logic spare_match;
  logic head_wait;
  logic spare_next;

  assign head_match  = hold_valid && (out_data.keyid == hold_keyid);
  assign spare_match = hold_valid && (spare_data.keyid == hold_keyid);
  assign head_wait   = head_held && head_match;

  assign push        = in_valid && in_ready;
  assign out_valid   = head_valid && !head_wait;
  assign pop         = out_valid && out_ready;
  assign main_free   = !head_valid || pop;

  assign spare_next  = !main_free && (spare_valid || push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid  <= 1'b0;
      spare_valid <= 1'b0;
      in_ready    <= 1'b0;
    end else begin
      if (main_free) begin
        head_valid <= spare_valid || push;
      end
      spare_valid <= spare_next;
      in_ready    <= enable && !spare_next;
    end
  end

  // Hold marks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_held  <= 1'b0;
      spare_held <= 1'b0;
    end else begin
      if (main_free) begin
        head_held <= spare_valid ? (spare_held && spare_match) : in_held;
      end else begin
        head_held <= head_held && head_match;
      end
      if (!main_free && push) begin
        spare_held <= in_held;
      end else begin
        spare_held <= spare_held && spare_match;
      end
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
