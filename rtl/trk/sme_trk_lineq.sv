// Line queue in a RAM. The head waits in the RAM output register until popped, so a
// pushed line is visible two cycles later. The caller reserves space, and a push into a
// full queue is allowed only together with a pop.
module sme_trk_lineq #(
    parameter  int unsigned DEPTH = 32,
    parameter  int unsigned WIDTH = 512,
    localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             push,
    input  logic [WIDTH-1:0] push_data,
    input  logic             pop,
    output logic             head_valid,
    output logic [WIDTH-1:0] head_data,
    output logic [CNT_W-1:0] count
);

  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic             fetch;

  // Lines in the RAM that the head register has not taken yet
  assign fetch = (count != CNT_W'(head_valid)) && (!head_valid || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr     <= '0;
      rd_ptr     <= '0;
      count      <= '0;
      head_valid <= 1'b0;
    end else begin
      if (push) begin
        wr_ptr <= (wr_ptr == PTR_W'(DEPTH - 1)) ? '0 : wr_ptr + 1'b1;
      end
      if (fetch) begin
        rd_ptr <= (rd_ptr == PTR_W'(DEPTH - 1)) ? '0 : rd_ptr + 1'b1;
      end
      count      <= count + CNT_W'(push) - CNT_W'(pop && head_valid);
      head_valid <= fetch || (head_valid && !pop);
    end
  end

  sme_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(push_data),
      .rd_en  (fetch),
      .rd_addr(rd_ptr),
      .rd_data(head_data)
  );

endmodule
