// Assertions bound into sme_mcache_wb
module sme_mcache_wb_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input sme_line_t                  c_look_line,
    input logic                       c_look_hit,
    input sme_wb_idx_t                c_look_idx,
    input logic                       c_alloc,
    input sme_wb_idx_t                c_alloc_idx,
    input logic                       c_fill,
    input sme_wb_idx_t                c_fill_idx,
    input logic                       m_alloc,
    input sme_wb_idx_t                m_alloc_idx,
    input logic                       m_fill,
    input sme_wb_idx_t                m_fill_idx,
    input logic                       c_bump,
    input sme_wb_idx_t                c_bump_idx,
    input logic                       bump_land,
    input sme_wb_idx_t                bump_land_idx,
    input logic                       evict_take,
    input sme_wb_idx_t                evict_idx,
    input logic                       tag_valid,
    input sme_wb_idx_t                tag_idx,
    input logic                       stuck_valid,
    input sme_wb_idx_t                stuck_idx,
    input sme_wb_state_e              state        [SME_WB],
    input sme_line_t                  line         [SME_WB],
    input logic          [SME_WB-1:0] ok,
    input logic          [SME_WB-1:0] hashed
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // Each bank keeps to its own half, which the top index bit tells apart
  localparam int unsigned HALF = SME_WB_W - 1;

  logic c_outside;
  logic m_outside;
  assign c_outside = (c_alloc && c_alloc_idx[HALF]) || (c_fill && c_fill_idx[HALF]) ||
      (c_bump && c_bump_idx[HALF]) || (evict_take && evict_idx[HALF]) ||
      (tag_valid && tag_idx[HALF]) || (stuck_valid && stuck_idx[HALF]);
  assign m_outside = (m_alloc && !m_alloc_idx[HALF]) || (m_fill && !m_fill_idx[HALF]);

  a_wb_c_half :
  assert property (!c_outside);
  a_wb_m_half :
  assert property (!m_outside);

  // Line that bank C's lookup of the clock before asked for
  sme_line_t c_looked;
  always_ff @(posedge clk) c_looked <= c_look_line;

  // Writers of each entry in this clock. A bump writes a clock after its decision.
  logic [SME_WB-1:0] fill_entry;
  logic [SME_WB-1:0] bump_entry;
  logic [SME_WB-1:0] tag_entry;

  always_comb begin
    for (int unsigned e = 0; e < SME_WB; e++) begin
      fill_entry[e] = (c_fill && c_fill_idx == sme_wb_idx_t'(e)) ||
          (m_fill && m_fill_idx == sme_wb_idx_t'(e));
      bump_entry[e] = bump_land && bump_land_idx == sme_wb_idx_t'(e);
      tag_entry[e] = tag_valid && tag_idx == sme_wb_idx_t'(e);
    end
  end

  // The line data is an AND-OR of its writers, so at most one may write an entry
  for (genvar e = 0; e < SME_WB; e++) begin : g_entry
    a_wb_one_writer :
    assert property ($onehot0({fill_entry[e], bump_entry[e], tag_entry[e]}));
  end

  // Victims take free entries
  a_wb_alloc_free :
  assert property ((!c_alloc || state[c_alloc_idx] == SME_WB_FREE) &&
      (!m_alloc || state[m_alloc_idx] == SME_WB_FREE) &&
      !(c_alloc && m_alloc && c_alloc_idx == m_alloc_idx));

  // A bump lands in the victim that bank C's lookup of the clock before found, because
  // its old version is read through that lookup's index. The victim may already have its
  // own walk, but that walk must not have asked for its tag yet.
  logic bump_open;
  assign bump_open = state[c_bump_idx] == SME_WB_NEEDWALK ||
      (state[c_bump_idx] == SME_WB_WALKING && !hashed[c_bump_idx]);

  a_wb_bump_target :
  assert property (c_bump |-> c_look_hit && c_look_idx == c_bump_idx &&
      line[c_bump_idx] == c_looked && bump_open && ok[c_bump_idx]);

endmodule

bind sme_mcache_wb sme_mcache_wb_chk u_wb_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .c_look_line  (c_look_line),
    .c_look_hit   (c_look_hit),
    .c_look_idx   (c_look_idx),
    .c_alloc      (c_alloc),
    .c_alloc_idx  (c_alloc_idx),
    .c_fill       (c_fill),
    .c_fill_idx   (c_fill_idx),
    .m_alloc      (m_alloc),
    .m_alloc_idx  (m_alloc_idx),
    .m_fill       (m_fill),
    .m_fill_idx   (m_fill_idx),
    .c_bump       (c_bump),
    .c_bump_idx   (c_bump_idx),
    .bump_land    (bump_land),
    .bump_land_idx(bump_land_idx),
    .evict_take   (evict_take),
    .evict_idx    (evict_idx),
    .tag_valid    (tag_valid),
    .tag_idx      (tag_idx),
    .stuck_valid  (stuck_valid),
    .stuck_idx    (stuck_idx),
    .state        (state),
    .line         (line),
    .ok           (ok),
    .hashed       (hashed)
);
