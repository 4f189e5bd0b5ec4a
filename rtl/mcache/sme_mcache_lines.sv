// One bank's data array: eight 64-bit column RAMs, whole-line read, per-column write
module sme_mcache_lines
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic                     clk,
    input  logic                     rd_en,
    input  logic      [  ADDR_W-1:0] rd_addr,
    output sme_data_t                rd_data,
    input  logic      [SME_COLS-1:0] wr_en,
    input  logic      [  ADDR_W-1:0] wr_addr,
    input  sme_data_t                wr_data
);

  for (genvar col = 0; col < SME_COLS; col++) begin : g_col
    sme_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(64)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en[col]),
        .wr_addr(wr_addr),
        .wr_data(wr_data[64*col+:64]),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data[64*col+:64])
    );
  end

endmodule
