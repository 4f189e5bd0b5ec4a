// Two-state model of the ASAP7 32x46 1R1W register file for the testbench
module fakeregfile_32x46 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 4:0] raddr_in,
    output logic [45:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 4:0] waddr_in,
    input  logic [45:0] wdata_in,
    input  logic [45:0] wmask_in
);

  logic [45:0] mem[32];
  logic [45:0] last_read;
  logic [45:0] noise;

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (wdata_in & wmask_in) | (mem[waddr_in] & ~wmask_in);
    end
  end

  // The macro's read data is unknown after a clock without a read. Verilator has no X, so we
  // drive the last read data with bit 0 and a moving pattern flipped, and a user that relies
  // on a hold sees wrong data in every clock of it. A read of the row being written returns
  // the old contents.
  always_ff @(posedge rclk) begin
    noise <= {noise[44:0], noise[45] ^ noise[44] ^ noise[0]};
    if (ren_in) begin
      last_read <= mem[raddr_in];
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= last_read ^ {noise[45:1], 1'b1};
    end
  end

endmodule
