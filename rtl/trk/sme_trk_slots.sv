// MAC slots of reads, by entry, with two writes per clock. Each answer channel writes
// its own RAM, and a flag per entry remembers which of the two holds the entry's slot.
module sme_trk_slots
  import sme_pkg::*;
#(
    parameter  int unsigned NUM_TRK = 128,
    localparam int unsigned IDX_W   = $clog2(NUM_TRK)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0]                     wr_en,
    input logic [1:0][         IDX_W-1:0] wr_addr,
    input logic [1:0][SME_MAC_SLOT_W-1:0] wr_data,

    input  logic                      rd_en,
    input  logic [         IDX_W-1:0] rd_addr,
    output logic [SME_MAC_SLOT_W-1:0] rd_data
);

  logic [NUM_TRK-1:0] second_q;
  logic second_rd_q;
  logic [1:0][SME_MAC_SLOT_W-1:0] bank_rd_data;

  // The two writes of one clock are for different entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q <= '0;
    end else begin
      if (wr_en[0]) second_q[wr_addr[0]] <= 1'b0;
      if (wr_en[1]) second_q[wr_addr[1]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      second_rd_q <= second_q[rd_addr];
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sme_ram_1r1w #(
        .DEPTH(NUM_TRK),
        .WIDTH(SME_MAC_SLOT_W)
    ) u_ram (
        .clk    (clk),
        .wr_en  (wr_en[b]),
        .wr_addr(wr_addr[b]),
        .wr_data(wr_data[b]),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(bank_rd_data[b])
    );
  end

  assign rd_data = bank_rd_data[second_rd_q];

endmodule
