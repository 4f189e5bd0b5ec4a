// Two-state model of an ASAP7 1R1W register file macro for the testbench
module sme_tb_regfile #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              wclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] last_read;
  logic [WIDTH-1:0] noise;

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
    noise <= {noise[WIDTH-2:0], noise[WIDTH-1] ^ noise[WIDTH-2] ^ noise[0]};
    if (ren_in) begin
      last_read <= mem[raddr_in];
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= last_read ^ {noise[WIDTH-1:1], 1'b1};
    end
  end

endmodule
