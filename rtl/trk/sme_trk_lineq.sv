// Line queue in a RAM. The head waits in the RAM output register until popped, so a
// pushed line is visible two cycles later. The caller reserves space, and a push into a
// full queue is allowed only together with a pop. The top FLOP_W bits of every entry can
// be kept in flops instead, so that their head comes from a flop and not from a macro.
module sme_trk_lineq #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 512,
    parameter  int unsigned FLOP_W = 0,
    localparam int unsigned PTR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W  = $clog2(DEPTH + 1),
    localparam int unsigned RAM_W  = WIDTH - FLOP_W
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
      .WIDTH(RAM_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr),
      .wr_data(push_data[RAM_W-1:0]),
      .rd_en  (fetch),
      .rd_addr(rd_ptr),
      .rd_data(head_data[RAM_W-1:0])
  );

  // Field kept in flops, read and held like the RAM output
  if (FLOP_W > 0) begin : g_flop_field
    logic [FLOP_W-1:0] field_mem  [DEPTH];
    logic [FLOP_W-1:0] field_head;

    always_ff @(posedge clk) begin
      if (push) begin
        field_mem[wr_ptr] <= push_data[WIDTH-1-:FLOP_W];
      end
      if (fetch) begin
        field_head <= field_mem[rd_ptr];
      end
    end

    assign head_data[WIDTH-1-:FLOP_W] = field_head;
  end

endmodule
