// Line queue that takes two pushes per clock. Even and odd positions sit in two RAM
// banks, so each bank sees at most one write per clock, and the head alternates between
// them. As in the single-push queue, the head waits in a RAM output register until
// popped, and the caller reserves space.
module sme_trk_lineq2 #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned PTR_W  = $clog2(DEPTH),
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned BANK_D = DEPTH / 2
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  logic [      1:0]            push,
    input  logic [      1:0][WIDTH-1:0] push_data,
    input  logic                        pop,
    output logic                        head_valid,
    output logic [WIDTH-1:0]            head_data,
    output logic [CNT_W-1:0]            count
);

  logic [PTR_W-1:0]            wr_ptr;
  logic [PTR_W-1:0]            rd_ptr;
  logic                        fetch;
  logic                        head_bank_q;
  logic [      1:0]            push_total;

  // Bank inputs, the first valid push at the write pointer and a second one after it
  logic [      1:0]            bank_wr_en;
  logic [      1:0][PTR_W-2:0] bank_wr_addr;
  logic [      1:0][WIDTH-1:0] bank_wr_data;
  logic [      1:0]            bank_rd_en;
  logic [      1:0][WIDTH-1:0] bank_rd_data;
  logic [PTR_W-1:0]            second_ptr;
  logic [WIDTH-1:0]            first_data;

  assign push_total = 2'(push[0]) + 2'(push[1]);
  assign fetch = (count != CNT_W'(head_valid)) && (!head_valid || pop);
  assign second_ptr = wr_ptr + 1'b1;
  assign first_data = push[0] ? push_data[0] : push_data[1];

  always_comb begin
    bank_wr_en   = '0;
    bank_wr_addr = '0;
    bank_wr_data = '0;
    if (push != '0) begin
      bank_wr_en[wr_ptr[0]]   = 1'b1;
      bank_wr_addr[wr_ptr[0]] = wr_ptr[PTR_W-1:1];
      bank_wr_data[wr_ptr[0]] = first_data;
    end
    if (push == 2'b11) begin
      bank_wr_en[second_ptr[0]]   = 1'b1;
      bank_wr_addr[second_ptr[0]] = second_ptr[PTR_W-1:1];
      bank_wr_data[second_ptr[0]] = push_data[1];
    end
  end

  always_comb begin
    bank_rd_en = '0;
    bank_rd_en[rd_ptr[0]] = fetch;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr      <= '0;
      rd_ptr      <= '0;
      count       <= '0;
      head_valid  <= 1'b0;
      head_bank_q <= 1'b0;
    end else begin
      wr_ptr <= wr_ptr + PTR_W'(push_total);
      if (fetch) begin
        rd_ptr      <= rd_ptr + 1'b1;
        head_bank_q <= rd_ptr[0];
      end
      count      <= count + CNT_W'(push_total) - CNT_W'(pop && head_valid);
      head_valid <= fetch || (head_valid && !pop);
    end
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    sme_ram_1r1w #(
        .DEPTH(BANK_D),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en[b]),
        .wr_addr(bank_wr_addr[b]),
        .wr_data(bank_wr_data[b]),
        .rd_en  (bank_rd_en[b]),
        .rd_addr(rd_ptr[PTR_W-1:1]),
        .rd_data(bank_rd_data[b])
    );
  end

  assign head_data = bank_rd_data[head_bank_q];

endmodule
