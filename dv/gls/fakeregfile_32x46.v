// ASAP7 32x46 register file macro for gate-level runs
`timescale 1ns / 1ps

module fakeregfile_32x46 (
    input  wire        rclk,
    input  wire        wclk,
    input  wire        ren_in,
    input  wire [ 4:0] raddr_in,
    output reg  [45:0] rdata_out,
    input  wire        wen_in,
    input  wire [ 4:0] waddr_in,
    input  wire [45:0] wdata_in,
    input  wire [45:0] wmask_in
);

  localparam integer DEPTH = 32;

  reg     [45:0] mem [0:DEPTH-1];
  integer        row;

  // An unknown enable, or an unknown address under a write, may hit any row, so every row
  // becomes unknown
  always @(posedge wclk) begin
    if (wen_in === 1'bx || wen_in === 1'bz || (wen_in && ^waddr_in === 1'bx)) begin
      for (row = 0; row < DEPTH; row = row + 1) begin
        mem[row] <= 46'bx;
      end
    end else if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // Read data is registered on rclk and unknown after a cycle without a read. A read of
  // the row being written returns the old contents.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 46'bx;
    end
  end

endmodule
