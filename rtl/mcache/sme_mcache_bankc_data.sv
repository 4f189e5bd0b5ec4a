// R, M and W of bank C: the data array read, the modify with forwarding from the
// three writes that the RAM has not seen yet, and the write. Counter responses leave
// from a register after M, and walk starts, bump results and victim copies leave M.
module sme_mcache_bankc_data
  import sme_pkg::*;
  import sme_meta_pkg::*;
  import sme_mcache_bankc_pkg::*;
#(
    parameter  type         stage_t = logic,
    parameter  int unsigned ENTRY_W = 7,
    parameter  int unsigned SETS    = 64,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned WAY_W   = $clog2(WAYS),
    localparam int unsigned DEPTH   = SETS * WAYS,
    localparam int unsigned ADDR_W  = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Decision of D and its column read
    input stage_t                     d_out,
    input logic                       rd_en,
    input logic          [ADDR_W-1:0] rd_addr,
    input sme_mshr_idx_t              d_mshr,
    input sme_data_t                  mshr_data  [SME_MSHRS],
    input sme_version_t               mshr_bumped,
    input sme_version_t               wb_bumped,
    input logic                       pin_enable,

    // Tag bits that M changes
    output logic             undirty,
    output logic             pin_we,
    output logic [SET_W-1:0] m_set,
    output logic [WAY_W-1:0] m_way,

    // Counter responses
    output logic                        rsp_valid,
    output logic      [    ENTRY_W-1:0] rsp_entry,
    output logic      [SME_MAJOR_W-1:0] rsp_major,
    output logic      [SME_MINOR_W-1:0] rsp_minor,
    output logic                        rsp_overflow,
    output logic                        rsp_fail,
    output sme_data_t                   rsp_line,
    output logic                        rsp_again,

    // Walk start and bump result
    output logic                                            start_valid,
    output logic           [SME_WALK_W-1:0]                 start_walk,
    output sme_page_t                                       start_page,
    output sme_level_t                                      start_levels,
    output logic           [ SME_CHAIN-1:0][SME_MSHR_W-1:0] start_mshr,
    output sme_anchor_e                                     start_anchor,
    output sme_mshr_idx_t                                   start_anchor_mshr,
    output sme_version_t                                    start_version,
    output logic                                            bump_rsp_valid,
    output sme_evict_idx_t                                  bump_rsp_walk,
    output sme_page_t                                       bump_rsp_page,
    output sme_bump_e                                       bump_rsp_status,
    output sme_level_t                                      bump_rsp_anchor,
    output sme_version_t                                    bump_rsp_version,
    output sme_evict_idx_t                                  bump_rsp_holder,

    // Victim copy to its write-back entry
    output logic        wb_fill,
    output sme_wb_idx_t wb_fill_idx,
    output sme_data_t   wb_fill_data,

    output logic busy
);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [ADDR_W-1:0] addr_t;

  function automatic addr_t addr_of(set_t set, way_t way);
    return {way, set};
  endfunction

  // The version source is spent in R
  /* verilator lint_off UNUSEDSIGNAL */
  stage_t    m_stage;
  /* verilator lint_on UNUSEDSIGNAL */

  sme_data_t rd_data;
  logic      wr_en;
  addr_t     wr_addr;
  sme_data_t wr_data;

  sme_mcache_lines #(
      .DEPTH(DEPTH)
  ) u_lines (
      .clk    (clk),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data),
      .wr_en  ({SME_COLS{wr_en}}),
      .wr_addr(wr_addr),
      .wr_data(wr_data)
  );

  logic      m_write;
  sme_data_t m_new;

  stage_t    r_stage;
  sme_data_t m_install;
  sme_data_t m_ram;

  logic      w_valid;
  set_t      w_set;
  way_t      w_way;
  sme_data_t w_data;
  logic      h1_valid;
  set_t      h1_set;
  way_t      h1_way;
  sme_data_t h1_data;
  logic      h2_valid;
  set_t      h2_set;
  way_t      h2_way;
  sme_data_t h2_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid  <= 1'b0;
      h1_valid <= 1'b0;
      h2_valid <= 1'b0;
    end else begin
      w_valid  <= m_write;
      h1_valid <= w_valid;
      h2_valid <= h1_valid;
    end
  end

  // MSHR line of an install, an AND-OR of one-hot selects. It is read in R, because a bump
  // of the pass ahead lands in the MSHR copy only at the end of that clock. The MSHR is
  // freed at D, but nothing writes its line before a new owner's fill or move.
  sme_mshr_idx_t r_mshr;
  sme_data_t     install_read;
  always_comb begin
    install_read = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      install_read = install_read | (mshr_data[x] & {SME_DATA_W{r_mshr == SME_MSHR_W'(x)}});
    end
  end

  // A bump in a write-back entry lands at the end of D and one in an MSHR at the end of R,
  // and either gives its new version in R
  sme_version_t r_version;
  always_comb begin
    case (r_stage.src)
      SME_CSRC_MSHR: r_version = mshr_bumped;
      SME_CSRC_WB: r_version = wb_bumped;
      default: r_version = r_stage.version;
    endcase
  end

  always_ff @(posedge clk) begin
    r_stage <= d_out;
    r_mshr <= d_mshr;
    m_stage <= r_stage;
    m_stage.version <= r_version;
    m_install <= install_read;
    m_ram <= rd_data;
    w_set <= m_stage.set;
    w_way <= m_stage.way;
    w_data <= m_new;
    h1_set <= w_set;
    h1_way <= w_way;
    h1_data <= w_data;
    h2_set <= h1_set;
    h2_way <= h1_way;
    h2_data <= h1_data;
    if (!rst_n) begin
      r_stage.op <= SME_COP_NONE;
      m_stage.op <= SME_COP_NONE;
    end
  end

  assign wr_en   = w_valid;
  assign wr_addr = addr_of(w_set, w_way);
  assign wr_data = w_data;

  // The RAM misses the writes of the three clocks since the read, so the line comes
  // from the youngest of them
  sme_data_t       m_line;
  sme_data_t       m_source[4];
  logic      [3:0] m_pick;
  always_comb begin
    m_source[0] = m_ram;
    m_source[1] = h2_data;
    m_source[2] = h1_data;
    m_source[3] = w_data;
    m_pick = 4'b0001;
    if (h2_valid && h2_set == m_stage.set && h2_way == m_stage.way) m_pick = 4'b0010;
    if (h1_valid && h1_set == m_stage.set && h1_way == m_stage.way) m_pick = 4'b0100;
    if (w_valid && w_set == m_stage.set && w_way == m_stage.way) m_pick = 4'b1000;
    m_line = '0;
    for (int unsigned k = 0; k < 4; k++) m_line = m_line | (m_source[k] & {SME_DATA_W{m_pick[k]}});
  end

  // Major and version increments of every source, ahead of the pick, so that no wide
  // increment follows the forwarding select
  logic         [SME_MAJOR_W-1:0] m_major_up;
  sme_version_t                   m_version_up;
  always_comb begin
    m_major_up   = '0;
    m_version_up = '0;
    for (int unsigned k = 0; k < 4; k++) begin
      m_major_up = m_major_up |
          ((m_source[k][SME_CTR_MAJOR_LSB+:SME_MAJOR_W] + 1'b1) & {SME_MAJOR_W{m_pick[k]}});
      m_version_up = m_version_up | (sme_version_next(sme_node_version(m_source[k], m_stage.slot)) &
                                     {SME_VERSION_W{m_pick[k]}});
    end
  end

  // Modify
  logic [        SME_MINOR_W-1:0] m_minor;
  logic [        SME_MAJOR_W-1:0] m_major;
  logic                           m_overflow;
  logic                           m_roll;
  logic [SME_PAGE_LINES_LOG2-1:0] m_line_idx;

  always_comb begin
    m_line_idx = m_stage.req.line[SME_PAGE_LINES_LOG2-1:0];
    m_minor = m_line[SME_MINOR_W*m_line_idx+:SME_MINOR_W];
    m_major = m_line[SME_CTR_MAJOR_LSB+:SME_MAJOR_W];
    m_roll = m_stage.req.write && m_stage.req.tag[0];
    m_overflow = m_stage.req.write && !m_roll && (m_minor == '1);
    m_write = 1'b0;
    m_new = m_line;
    case (m_stage.op)
      SME_COP_RSP: begin
        if (m_roll) begin
          m_write = 1'b1;
          m_new[SME_CTR_MINOR_LSB+:SME_CTR_MAJOR_LSB] = '0;
          m_new[SME_CTR_MAJOR_LSB+:SME_MAJOR_W] = m_major_up;
        end else if (m_stage.req.write && !m_overflow) begin
          m_write = 1'b1;
          m_new[SME_MINOR_W*m_line_idx+:SME_MINOR_W] = m_minor + 1'b1;
        end
      end
      SME_COP_INSTALL: begin
        m_write = 1'b1;
        m_new   = m_install;
      end
      SME_COP_BUMP: begin
        m_write = 1'b1;
        m_new[SME_VERSION_W*m_stage.slot+:SME_VERSION_W] = m_version_up;
      end
      default: ;
    endcase
  end

  // An overflow changes nothing, so it takes back the dirty bit that its lookup set,
  // unless the line was dirty before or a younger write or install in R has set it again
  always_comb begin
    undirty = m_stage.op == SME_COP_RSP && m_overflow && !m_stage.was_dirty;
    if (r_stage.set == m_stage.set && r_stage.way == m_stage.way &&
        ((r_stage.op == SME_COP_RSP && r_stage.req.write) || r_stage.op == SME_COP_INSTALL ||
         r_stage.op == SME_COP_BUMP)) begin
      undirty = 1'b0;
    end
  end

  // Counter responses, registered
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      rsp_valid <= 1'b0;
    end else begin
      rsp_valid <= (m_stage.op == SME_COP_RSP) || (m_stage.op == SME_COP_FAIL) || (m_stage.op == SME_COP_AGAIN);
    end
    rsp_entry <= m_stage.req.entry;
    rsp_major <= m_major;
    rsp_minor <= m_stage.req.write && !m_overflow && !m_roll ? m_minor + 1'b1 : m_minor;
    rsp_overflow <= (m_stage.op == SME_COP_RSP) && m_overflow;
    rsp_fail <= (m_stage.op == SME_COP_FAIL);
    rsp_again <= (m_stage.op == SME_COP_AGAIN);
    rsp_line <= m_line;
  end

  // Walk start
  assign start_valid = (m_stage.op == SME_COP_START);
  assign start_walk = m_stage.walk_slot;
  assign start_page = m_stage.page;
  assign start_levels = m_stage.levels;
  assign start_mshr = m_stage.mshr;
  assign start_anchor = m_stage.anchor;
  assign start_anchor_mshr = m_stage.anchor_mshr;
  assign start_version = sme_node_version(m_line, m_stage.slot);

  // Bump result
  assign bump_rsp_valid = (m_stage.op == SME_COP_BUMP) || (m_stage.op == SME_COP_BUMPRSP);
  assign bump_rsp_walk = m_stage.evict;
  assign bump_rsp_page = m_stage.page;
  assign bump_rsp_status = m_stage.bump;
  assign bump_rsp_holder = m_stage.holder;
  assign bump_rsp_anchor = m_stage.levels;
  assign bump_rsp_version = (m_stage.op == SME_COP_BUMP) ? m_version_up : m_stage.version;

  // Victim copy to its write-back entry
  assign wb_fill = (m_stage.op == SME_COP_INSTALL) && m_stage.victim;
  assign wb_fill_idx = m_stage.wb;
  assign wb_fill_data = m_line;


  assign pin_we = pin_enable && m_stage.op == SME_COP_RSP && m_overflow;

  assign m_set = m_stage.set;
  assign m_way = m_stage.way;
  assign busy = (r_stage.op != SME_COP_NONE) || (m_stage.op != SME_COP_NONE) || w_valid;

endmodule
