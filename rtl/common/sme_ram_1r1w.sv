// RAM with one read and one write port and a synchronous read. rd_data changes only in the
// clock after rd_en and holds otherwise, and a read of the address being written returns the
// old contents. Arrays over the flow's flop limit are built from the platform's register file
// macros, which synthesis always does and simulation does under SME_RAM_MACROS.
`ifdef SYNTHESIS
`ifndef SME_RAM_MACROS
`define SME_RAM_MACROS
`endif
`endif

module sme_ram_1r1w #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data
);

`ifdef SME_RAM_MACROS
  localparam int unsigned FLOP_BITS_MAX = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH) > FLOP_BITS_MAX;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

`ifdef SYNTHESIS
  localparam bit KEEP_ARRAY = !USE_MACRO;
`else
  localparam bit KEEP_ARRAY = 1'b1;
`endif

  logic [WIDTH-1:0] array_rd_data;
  logic [WIDTH-1:0] macro_rd_data;

  assign rd_data = USE_MACRO ? macro_rd_data : array_rd_data;

  // Simulation keeps the array beside the macros, because bound checkers read its rows
  if (KEEP_ARRAY) begin : g_array
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // A read of the address being written returns the old contents
    always_ff @(posedge clk) begin
      if (rd_en) begin
        array_rd_data <= mem[rd_addr];
      end
    end
  end else begin : g_no_array
    assign array_rd_data = '0;
  end

  if (!USE_MACRO) begin : g_no_macro
    assign macro_rd_data = '0;
  end else begin : g_macro
`ifdef SME_RAM_MACROS
    // Macro shape, then banks of depth and slices of width
    localparam int unsigned MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
    localparam int unsigned MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned SLICES = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
    localparam int unsigned PAD_W = SLICES * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_wr_addr;
    logic [MACRO_ADDR_W-1:0] macro_rd_addr;
    logic [BANK_W-1:0] wr_bank;
    logic [BANK_W-1:0] rd_bank;
    logic [BANK_W-1:0] rd_bank_q;
    logic rd_en_q;
    logic [WIDTH-1:0] rd_fresh;
    logic [WIDTH-1:0] rd_hold_q;
    logic [PAD_W-1:0] wr_data_pad;
    logic [PAD_W-1:0] rd_data_bank[BANKS];

    assign macro_wr_addr = MACRO_ADDR_W'(wr_addr);
    assign macro_rd_addr = MACRO_ADDR_W'(rd_addr);
    assign wr_data_pad   = PAD_W'(wr_data);

    if (BANKS > 1) begin : g_bank_sel
      assign wr_bank = BANK_W'(wr_addr >> MACRO_ADDR_W);
      assign rd_bank = BANK_W'(rd_addr >> MACRO_ADDR_W);
    end else begin : g_one_bank
      assign wr_bank = '0;
      assign rd_bank = '0;
    end

    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_bank_q <= rd_bank;
      end
    end

    // The macro's read data is undefined after a clock without a read, while users of the
    // array rely on rd_data holding. We keep the data of the last read in a register and
    // select it in every clock that does not follow a read, which puts one 2:1 select
    // behind the macro's clock-to-output.
    assign rd_fresh = WIDTH'(rd_data_bank[rd_bank_q]);

    always_ff @(posedge clk) begin
      rd_en_q <= rd_en;
      if (rd_en_q) begin
        rd_hold_q <= rd_fresh;
      end
    end

    assign macro_rd_data = rd_en_q ? rd_fresh : rd_hold_q;

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      logic bank_wr_en;
      logic bank_rd_en;

      assign bank_wr_en = wr_en && (wr_bank == BANK_W'(bank));
      assign bank_rd_en = rd_en && (rd_bank == BANK_W'(bank));

      for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
        logic [MACRO_WIDTH-1:0] slice_wr_data;
        logic [MACRO_WIDTH-1:0] slice_rd_data;
        logic [MACRO_ADDR_W-1:0] slice_wr_addr;
        logic [MACRO_ADDR_W-1:0] slice_rd_addr;
        logic slice_wr_en;
        logic slice_rd_en;

        assign slice_wr_data = wr_data_pad[slice*MACRO_WIDTH+:MACRO_WIDTH];
        assign rd_data_bank[bank][slice*MACRO_WIDTH+:MACRO_WIDTH] = slice_rd_data;

        // Every macro gets its own address and enable drivers. Synthesis does not see
        // the macro pin load, so otherwise one gate sized for a single pin drives all
        // macros of the array.
        for (genvar bit_index = 0; bit_index < MACRO_ADDR_W; bit_index++) begin : g_addr_buf
          BUFx4f_ASAP7_75t_R u_wr_buf (
              .A(macro_wr_addr[bit_index]),
              .Y(slice_wr_addr[bit_index])
          );
          BUFx4f_ASAP7_75t_R u_rd_buf (
              .A(macro_rd_addr[bit_index]),
              .Y(slice_rd_addr[bit_index])
          );
        end

        BUFx4f_ASAP7_75t_R u_wr_en_buf (
            .A(bank_wr_en),
            .Y(slice_wr_en)
        );
        BUFx4f_ASAP7_75t_R u_rd_en_buf (
            .A(bank_rd_en),
            .Y(slice_rd_en)
        );

        if (MACRO_DEPTH == 32) begin : g_rf32
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (slice_rd_en),
              .raddr_in (slice_rd_addr),
              .rdata_out(slice_rd_data),
              .wen_in   (slice_wr_en),
              .waddr_in (slice_wr_addr),
              .wdata_in (slice_wr_data),
              .wmask_in ('1)
          );
        end else if (MACRO_DEPTH == 64) begin : g_rf64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (slice_rd_en),
              .raddr_in (slice_rd_addr),
              .rdata_out(slice_rd_data),
              .wen_in   (slice_wr_en),
              .waddr_in (slice_wr_addr),
              .wdata_in (slice_wr_data),
              .wmask_in ('1)
          );
        end else begin : g_rf128
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .wclk     (clk),
              .ren_in   (slice_rd_en),
              .raddr_in (slice_rd_addr),
              .rdata_out(slice_rd_data),
              .wen_in   (slice_wr_en),
              .waddr_in (slice_wr_addr),
              .wdata_in (slice_wr_data),
              .wmask_in ('1)
          );
        end
      end
    end
`endif
  end

endmodule
