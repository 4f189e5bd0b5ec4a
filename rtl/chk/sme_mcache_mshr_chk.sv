// Assertions bound into sme_mcache_mshr
module sme_mcache_mshr_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input sme_line_t                                       c_look_line,
    input logic                                            c_look_hit,
    input sme_mshr_idx_t                                   c_look_idx,
    input sme_line_t                                       m_look_line,
    input logic                                            c_alloc,
    input logic            [SME_CHAIN-1:0]                 c_alloc_level,
    input logic            [SME_CHAIN-1:0][SME_MSHR_W-1:0] c_alloc_idx,
    input logic                                            c_bump,
    input sme_mshr_idx_t                                   c_bump_idx,
    input logic                                            m_alloc,
    input sme_mshr_idx_t                                   m_alloc_idx,
    input logic                                            m_move,
    input sme_mshr_idx_t                                   m_move_idx,
    input logic                                            m_write,
    input sme_mshr_idx_t                                   m_write_idx,
    input logic                                            r_valid,
    input sme_mshr_idx_t                                   r_idx,
    input sme_mshr_state_e                                 state        [SME_MSHRS],
    input sme_line_t                                       line         [SME_MSHRS],
    input logic            [SME_MSHRS-1:0]                 mac,
    input logic                                            bump_land,
    input sme_mshr_idx_t                                   bump_land_idx,
    input logic            [    CNT_W-1:0]                 avail_now,
    input logic            [    CNT_W-1:0]                 c_avail
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n || clear);

  // Lines that the lookups of the clock before asked for
  sme_line_t c_looked;
  sme_line_t m_looked;
  always_ff @(posedge clk) begin
    c_looked <= c_look_line;
    m_looked <= m_look_line;
  end

  // Writers of each entry in this clock
  logic [SME_MSHRS-1:0] fill_entry;
  logic [SME_MSHRS-1:0] move_entry;
  logic [SME_MSHRS-1:0] write_entry;
  logic [SME_MSHRS-1:0] bump_entry;
  logic [SME_MSHRS-1:0] alloc_twice;

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      int unsigned allocs;
      fill_entry[x] = r_valid && r_idx == SME_MSHR_W'(x);
      move_entry[x] = m_move && m_move_idx == SME_MSHR_W'(x);
      write_entry[x] = m_write && m_write_idx == SME_MSHR_W'(x);
      bump_entry[x] = bump_land && bump_land_idx == SME_MSHR_W'(x);
      allocs = (m_alloc && m_alloc_idx == SME_MSHR_W'(x)) ? 1 : 0;
      for (int unsigned j = 0; j < SME_CHAIN; j++) begin
        if (c_alloc && c_alloc_level[j] && c_alloc_idx[j] == SME_MSHR_W'(x)) allocs++;
      end
      alloc_twice[x] = allocs > 1;
    end
  end

  // The line data is an AND-OR of its writers, so a fill, a move and a bump must never
  // meet in one entry. A slot write masks the fill and the move in its own slot and may
  // meet them, but not a bump.
  logic [SME_MSHRS-1:0] met;
  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      met[x] = (fill_entry[x] && move_entry[x]) ||
          (bump_entry[x] && (fill_entry[x] || move_entry[x] || write_entry[x]));
    end
  end

  a_mshr_one_writer :
  assert property (met == '0);

  // One owner per entry: every allocation takes a free entry, and no entry twice
  logic alloc_busy;
  always_comb begin
    alloc_busy = m_alloc && state[m_alloc_idx] != SME_MSHR_FREE;
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      if (c_alloc && c_alloc_level[j] && state[c_alloc_idx[j]] != SME_MSHR_FREE) alloc_busy = 1'b1;
    end
  end

  a_mshr_alloc_free :
  assert property (alloc_twice == '0 && !alloc_busy);

  // A bump lands in the verified node line that bank C's lookup of the clock before found,
  // because its old version is read through that lookup's index
  a_mshr_bump_target :
  assert property (c_bump |-> c_look_hit && c_look_idx == c_bump_idx &&
      line[c_bump_idx] == c_looked && state[c_bump_idx] == SME_MSHR_VERIFIED && !mac[c_bump_idx]);

  // A slot write lands in the MAC line that bank M looked up, found by the lookup or
  // taken by bank M's decision of the clock before
  a_mshr_write_target :
  assert property (m_write |-> line[m_write_idx] == m_looked && mac[m_write_idx] &&
      state[m_write_idx] != SME_MSHR_FREE);

  // The registered room never claims more than is free now
  a_mshr_avail_bound :
  assert property (c_avail <= avail_now);

endmodule

bind sme_mcache_mshr sme_mcache_mshr_chk u_mshr_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (clear),
    .c_look_line  (c_look_line),
    .c_look_hit   (c_look_hit),
    .c_look_idx   (c_look_idx),
    .m_look_line  (m_look_line),
    .c_alloc      (c_alloc),
    .c_alloc_level(c_alloc_level),
    .c_alloc_idx  (c_alloc_idx),
    .c_bump       (c_bump),
    .c_bump_idx   (c_bump_idx),
    .m_alloc      (m_alloc),
    .m_alloc_idx  (m_alloc_idx),
    .m_move       (m_move),
    .m_move_idx   (m_move_idx),
    .m_write      (m_write),
    .m_write_idx  (m_write_idx),
    .r_valid      (r_valid),
    .r_idx        (r_idx),
    .state        (state),
    .line         (line),
    .mac          (mac),
    .bump_land    (bump_land),
    .bump_land_idx(bump_land_idx),
    .avail_now    (avail_now),
    .c_avail      (c_avail)
);
