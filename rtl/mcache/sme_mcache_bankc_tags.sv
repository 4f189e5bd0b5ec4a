// Tag arrays of bank C: tags and levels in a RAM row per set, and the valid, dirty and
// pin bits and round-robin pointers in flops, because they need a reset. One set is read
// per clock, at the end of P into T.
module sme_mcache_bankc_tags
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter  int unsigned SETS   = 64,
    localparam int unsigned SET_W  = $clog2(SETS),
    localparam int unsigned WAYS   = SME_META_WAYS,
    localparam int unsigned WAY_W  = $clog2(WAYS),
    localparam int unsigned TAGF_W = SME_LINE_W - SET_W
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Set read at the end of P, and the set that T holds
    input logic [SET_W-1:0] read_set,
    input logic [SET_W-1:0] t_set,

    // The set in T
    output logic [ WAYS-1:0]             t_valid,
    output logic [ WAYS-1:0]             t_dirty,
    output logic [ WAYS-1:0]             t_pin,
    output logic [ WAYS-1:0]             t_unused,
    output logic [WAY_W-1:0]             t_rr,
    output logic [ WAYS-1:0][       2:0] t_level,
    output logic [ WAYS-1:0][TAGF_W-1:0] t_tag,

    // Writes. An install writes its whole row from the set that D holds.
    input logic                                ins_we,
    input logic       [ SET_W-1:0]             ins_set,
    input logic       [ WAY_W-1:0]             ins_way,
    input logic                                ins_dirty,
    input logic                                ins_pin,
    input logic                                ins_unused,
    input logic       [TAGF_W-1:0]             ins_tag,
    input sme_level_t                          ins_level,
    input logic       [  WAYS-1:0][       2:0] row_level,
    input logic       [  WAYS-1:0][TAGF_W-1:0] row_tag,
    input logic                                set_dirty,
    input logic       [ SET_W-1:0]             dirty_set,
    input logic       [ WAY_W-1:0]             dirty_way,
    input logic                                undirty,
    input logic                                pin_we,
    input logic       [ SET_W-1:0]             m_set,
    input logic       [ WAY_W-1:0]             m_way,
    input logic                                unpin_we,
    input logic       [ SET_W-1:0]             unpin_set,
    input logic       [ WAY_W-1:0]             unpin_way,
    input logic                                use_we,
    input logic       [ SET_W-1:0]             use_set,
    input logic       [ WAY_W-1:0]             use_way,

    // The install of the previous clock
    output logic             last_ins,
    output logic [WAY_W-1:0] last_way
);

  typedef struct packed {
    logic [WAYS-1:0][2:0]        level;
    logic [WAYS-1:0][TAGF_W-1:0] tag;
  } row_t;

  logic [ WAYS-1:0] tag_valid [SETS];
  logic [ WAYS-1:0] dirty     [SETS];
  logic [ WAYS-1:0] pin       [SETS];
  logic [ WAYS-1:0] unused    [SETS];
  logic [WAY_W-1:0] rr        [SETS];
  row_t             row_read;
  row_t             row_write;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned s = 0; s < SETS; s++) begin
        tag_valid[s] <= '0;
        dirty[s] <= '0;
        pin[s] <= '0;
        unused[s] <= '0;
        rr[s] <= '0;
      end
    end else begin
      if (undirty) dirty[m_set][m_way] <= 1'b0;
      if (set_dirty) dirty[dirty_set][dirty_way] <= 1'b1;
      if (ins_we) begin
        tag_valid[ins_set][ins_way] <= 1'b1;
        dirty[ins_set][ins_way] <= ins_dirty;
        pin[ins_set][ins_way] <= ins_pin;
        unused[ins_set][ins_way] <= ins_unused;
        rr[ins_set] <= ins_way + 1'b1;
      end
      if (use_we) unused[use_set][use_way] <= 1'b0;
      if (pin_we) pin[m_set][m_way] <= 1'b1;
      if (unpin_we) pin[unpin_set][unpin_way] <= 1'b0;
    end
  end

  always_comb begin
    row_write.level = row_level;
    row_write.tag = row_tag;
    row_write.level[ins_way] = ins_level;
    row_write.tag[ins_way] = ins_tag;
  end

  sme_ram_1r1w #(
      .DEPTH(SETS),
      .WIDTH($bits(row_t))
  ) u_row (
      .clk    (clk),
      .wr_en  (ins_we),
      .wr_addr(ins_set),
      .wr_data(row_write),
      .rd_en  (1'b1),
      .rd_addr(read_set),
      .rd_data(row_read)
  );

  // The row was read at the end of P, so it misses an install of that clock
  logic       [ SET_W-1:0] last_set;
  logic       [TAGF_W-1:0] last_tag;
  sme_level_t              last_level;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      last_ins <= 1'b0;
    end else begin
      last_ins <= ins_we;
    end
    last_set   <= ins_set;
    last_way   <= ins_way;
    last_tag   <= ins_tag;
    last_level <= ins_level;
  end

  always_comb begin
    t_valid = tag_valid[t_set];
    t_dirty = dirty[t_set];
    t_pin = pin[t_set];
    t_unused = unused[t_set];
    t_rr = rr[t_set];
    t_level = row_read.level;
    t_tag = row_read.tag;
    if (last_ins && last_set == t_set) begin
      t_level[last_way] = last_level;
      t_tag[last_way]   = last_tag;
    end
  end

endmodule
