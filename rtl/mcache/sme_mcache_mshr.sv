// MSHR file of the metadata cache. Each bank looks up one line per clock against every
// busy MSHR in flops and gets its answer a clock later. The free MSHRs for bank C are
// picked from the previous clock's state, so bank C checks that they are still free
// before it takes them. Line data stays in flops because the walker reads it in the same
// clock, and each write lands per column or per version field from one-hot selects.
module sme_mcache_mshr
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Node levels of the region, which a first miss reserves
    input sme_level_t levels,

    // Line lookups of both banks, results one clock later
    input  sme_line_t     c_look_line,
    output logic          c_look_hit,
    output sme_mshr_idx_t c_look_idx,
    input  sme_line_t     m_look_line,
    output logic          m_look_hit,
    output sme_mshr_idx_t m_look_idx,

    // Free MSHRs for bank C (lowest first) and for a MAC miss (highest), and the count
    // that bank C has reserved for the missing levels of its walks
    output logic          [SME_CHAIN-1:0]                 c_pick_valid,
    output logic          [SME_CHAIN-1:0][SME_MSHR_W-1:0] c_pick,
    output logic                                          c_pick_fresh,
    input  logic          [    CNT_W-1:0]                 c_reserved,
    output logic          [    CNT_W-1:0]                 c_avail,
    output logic                                          m_pick_valid,
    output sme_mshr_idx_t                                 m_pick,
    output logic                                          m_room,

    // Bank C, one MSHR per level of a chain
    input  logic                                                    c_alloc,
    input  logic          [          SME_CHAIN-1:0]                 c_alloc_level,
    input  logic          [          SME_CHAIN-1:0][SME_MSHR_W-1:0] c_alloc_idx,
    input  sme_line_t                                               c_alloc_chain   [SME_CHAIN],
    input  logic                                                    c_alloc_prefetch,
    input  logic                                                    c_use,
    input  sme_mshr_idx_t                                           c_use_idx,
    input  logic                                                    c_dep,
    input  sme_mshr_idx_t                                           c_dep_idx,
    input  logic                                                    c_install,
    input  sme_mshr_idx_t                                           c_install_idx,
    input  logic                                                    c_bump,
    input  sme_mshr_idx_t                                           c_bump_idx,
    input  logic          [                    2:0]                 c_bump_slot,
    output sme_version_t                                            c_bumped,
    // Minor written by an answer from the copy, and counter lines whose wait list still
    // holds requests, which a failed fetch must answer before it is freed
    input  logic                                                    c_write,
    input  sme_mshr_idx_t                                           c_write_idx,
    input  logic          [SME_PAGE_LINES_LOG2-1:0]                 c_write_slot,
    input  logic          [        SME_MINOR_W-1:0]                 c_write_minor,
    input  logic          [          SME_MSHRS-1:0]                 c_hold,

    // Bank M
    input logic                               m_alloc,
    input sme_mshr_idx_t                      m_alloc_idx,
    input logic                               m_alloc_move,
    input sme_line_t                          m_alloc_line,
    input logic          [               7:0] m_alloc_mask,
    input logic                               m_alloc_dirty,
    input logic                               m_move,
    input sme_mshr_idx_t                      m_move_idx,
    input sme_data_t                          m_move_data,
    input logic                               m_write,
    input sme_mshr_idx_t                      m_write_idx,
    input logic          [               2:0] m_write_slot,
    input logic          [SME_MAC_SLOT_W-1:0] m_write_value,
    input logic                               m_release,
    input sme_mshr_idx_t                      m_release_idx,

    // DRAM and walker
    input logic                          ar_taken,
    input sme_mshr_idx_t                 ar_idx,
    input logic                          r_valid,
    input sme_mshr_idx_t                 r_idx,
    input sme_data_t                     r_data,
    input logic                          r_bad,
    input logic                          r_error,
    input logic          [SME_MSHRS-1:0] verify,
    input logic          [SME_MSHRS-1:0] fail,
    input logic                          release_valid,
    input sme_mshr_idx_t                 release_idx,

    // State
    output sme_mshr_state_e                  state     [SME_MSHRS],
    output sme_line_t                        line      [SME_MSHRS],
    output logic            [ SME_MSHRS-1:0] mac,
    output sme_level_t                       level     [SME_MSHRS],
    output sme_data_t                        data      [SME_MSHRS],
    output logic            [           7:0] mask      [SME_MSHRS],
    output logic            [ SME_MSHRS-1:0] dirty,
    output logic            [ SME_MSHRS-1:0] unused,
    // A failed fill sets poison, and read_error as well when the fill was an error
    // response without poison
    output logic            [ SME_MSHRS-1:0] poison,
    output logic            [ SME_MSHRS-1:0] read_error,
    output logic            [SME_DEPS_W-1:0] deps      [SME_MSHRS],
    output logic            [ SME_MSHRS-1:0] free,
    output logic            [ SME_MSHRS-1:0] failed,
    output logic                             all_free,
    output logic                             freed
);

  logic [CNT_W-1:0] free_count;
  always_comb begin
    free_count = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      free[x]    = (state[x] == SME_MSHR_FREE);
      failed[x]  = (state[x] == SME_MSHR_FAILED);
      free_count = free_count + CNT_W'(free[x]);
    end
  end
  assign all_free = (free == '1);

  // Room, registered from this clock's count less what this clock's decisions take: a
  // first miss takes its MSHR and reserves the levels above it, and a MAC miss takes one.
  // MSHRs freed in this clock count a clock later. Bank C never reserves more than it
  // has free, and neither bank takes more than the room it was given, so nothing wraps.
  logic [CNT_W-1:0] avail_now;
  logic [CNT_W-1:0] chain_take;
  logic [CNT_W-1:0] avail_after[4];
  logic [      1:0] taken;
  assign avail_now  = free_count - c_reserved;
  assign chain_take = CNT_W'(levels) + CNT_W'(1);
  assign taken      = {c_alloc && c_alloc_level[0], m_alloc};

  always_comb begin
    for (int unsigned k = 0; k < 4; k++) begin
      avail_after[k] = avail_now - (k[1] ? chain_take : '0) - CNT_W'(k[0]);
    end
  end

  // MAC misses leave the walk share and the reservations alone, counting a chain
  // reserved in the same clock
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c_avail <= '0;
      m_room  <= 1'b0;
    end else begin
      c_avail <= avail_after[taken];
      m_room  <= avail_after[taken] > CNT_W'(SME_MSHRS_WALK + SME_CHAIN);
    end
  end

  // Lookups. A line is in at most one MSHR, so the index is an OR of the matches and not
  // a priority chain through all entries.
  logic          [SME_MSHRS-1:0] c_match;
  logic          [SME_MSHRS-1:0] m_match;
  sme_mshr_idx_t                 c_match_idx;
  sme_mshr_idx_t                 m_match_idx;
  always_comb begin
    c_match_idx = '0;
    m_match_idx = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      c_match[x]  = !free[x] && !mac[x] && line[x] == c_look_line;
      m_match[x]  = !free[x] && mac[x] && line[x] == m_look_line;
      c_match_idx = c_match_idx | (SME_MSHR_W'(x) & {SME_MSHR_W{c_match[x]}});
      m_match_idx = m_match_idx | (SME_MSHR_W'(x) & {SME_MSHR_W{m_match[x]}});
    end
  end

  always_ff @(posedge clk) begin
    c_look_hit <= 1'b0;
    if (c_match != '0) c_look_hit <= 1'b1;
    c_look_idx <= c_match_idx;
    m_look_hit <= 1'b0;
    if (m_match != '0) m_look_hit <= 1'b1;
    m_look_idx <= m_match_idx;
  end

  // Bank C picks, registered from this clock's free vector. Every entry's rank among the
  // free ones comes from a prefix count that saturates at RANK_MAX, so the pick is a few
  // adder levels deep instead of a walk through all entries.
  localparam int unsigned RANK_W = $clog2(SME_CHAIN + 2);
  localparam int unsigned RANK_MAX = SME_CHAIN + 1;
  localparam int unsigned PREFIX_STEPS = $clog2(SME_MSHRS);

  function automatic logic [RANK_W-1:0] rank_add(logic [RANK_W-1:0] a, logic [RANK_W-1:0] b);
    logic [RANK_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (RANK_W + 1)'(RANK_MAX)) ? RANK_W'(RANK_MAX) : RANK_W'(sum);
  endfunction

  logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] pick_next;
  logic [SME_CHAIN-1:0]                 pick_valid_next;
  logic [SME_MSHRS-1:0]                 pick_mask_next;
  logic [SME_MSHRS-1:0]                 c_pick_mask;
  logic [   RANK_W-1:0]                 free_rank       [SME_MSHRS];

  always_comb begin
    logic [RANK_W-1:0] prefix[PREFIX_STEPS+1][SME_MSHRS];
    for (int unsigned x = 0; x < SME_MSHRS; x++) prefix[0][x] = RANK_W'(free[x]);
    for (int unsigned step = 0; step < PREFIX_STEPS; step++) begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (x >= (1 << step)) begin
          prefix[step+1][x] = rank_add(prefix[step][x], prefix[step][x-(1<<step)]);
        end else begin
          prefix[step+1][x] = prefix[step][x];
        end
      end
    end
    for (int unsigned x = 0; x < SME_MSHRS; x++) free_rank[x] = prefix[PREFIX_STEPS][x];
  end

  always_comb begin
    pick_next = '0;
    pick_valid_next = '0;
    pick_mask_next = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      pick_mask_next[x] = free[x] && free_rank[x] <= RANK_W'(SME_CHAIN);
    end
    for (int unsigned j = 0; j < SME_CHAIN; j++) begin
      pick_valid_next[j] = free_rank[SME_MSHRS-1] > RANK_W'(j);
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (free[x] && free_rank[x] == RANK_W'(j + 1)) pick_next[j] = pick_next[j] | SME_MSHR_W'(x);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      c_pick_valid <= '0;
      c_pick_mask  <= '0;
    end else begin
      c_pick_valid <= pick_valid_next;
      c_pick_mask  <= pick_mask_next;
    end
    c_pick <= pick_next;
  end
  assign c_pick_fresh = ((c_pick_mask & ~free) == '0);

  // MAC pick from the current state, away from the chain picks
  always_comb begin
    m_pick_valid = 1'b0;
    m_pick = '0;
    for (int x = 0; x < int'(SME_MSHRS); x++) begin
      if (free[x] && !c_pick_mask[x]) begin
        m_pick_valid = 1'b1;
        m_pick = sme_mshr_idx_t'(x);
      end
    end
  end

  // A failed counter line or node is dropped once no walk holds it and its list is empty
  logic [SME_MSHRS-1:0] drop;
  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      drop[x] = failed[x] && !mac[x] && deps[x] == '0 && !c_hold[x];
    end
  end

  always_comb begin
    freed = c_install || m_release;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (drop[x]) freed = 1'b1;
    end
  end

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        state[x] <= SME_MSHR_FREE;
        deps[x]  <= '0;
      end
      mac <= '0;
      dirty <= '0;
      unused <= '0;
      poison <= '0;
      read_error <= '0;
    end else begin
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (drop[x]) state[x] <= SME_MSHR_FREE;
        if (verify[x]) state[x] <= SME_MSHR_VERIFIED;
        if (fail[x]) state[x] <= SME_MSHR_FAILED;
        if (r_valid && r_idx == SME_MSHR_W'(x)) begin
          poison[x] <= r_bad;
          read_error[x] <= r_error;
          state[x] <= (mac[x] && r_bad) ? SME_MSHR_FAILED : SME_MSHR_ARRIVED;
        end
        if (ar_taken && ar_idx == SME_MSHR_W'(x)) state[x] <= SME_MSHR_FETCH;
        if (m_move && m_move_idx == SME_MSHR_W'(x)) state[x] <= SME_MSHR_ALLOC;
      end

      if (c_dep && !(release_valid && release_idx == c_dep_idx)) begin
        deps[c_dep_idx] <= deps[c_dep_idx] + 1'b1;
      end
      if (release_valid && !(c_dep && release_idx == c_dep_idx)) begin
        deps[release_idx] <= deps[release_idx] - 1'b1;
      end

      if (c_alloc) begin
        for (int unsigned j = 0; j < SME_CHAIN; j++) begin
          if (c_alloc_level[j]) begin
            state[c_alloc_idx[j]]  <= SME_MSHR_ALLOC;
            mac[c_alloc_idx[j]]    <= 1'b0;
            dirty[c_alloc_idx[j]]  <= 1'b0;
            poison[c_alloc_idx[j]] <= 1'b0;
            read_error[c_alloc_idx[j]] <= 1'b0;
            deps[c_alloc_idx[j]]   <= '0;
            unused[c_alloc_idx[j]] <= c_alloc_prefetch && j == 0;
          end
        end
      end
      if (c_use) unused[c_use_idx] <= 1'b0;
      if (c_install) state[c_install_idx] <= SME_MSHR_FREE;
      if (c_bump) dirty[c_bump_idx] <= 1'b1;
      if (c_write) dirty[c_write_idx] <= 1'b1;

      if (m_alloc) begin
        state[m_alloc_idx]  <= m_alloc_move ? SME_MSHR_MOVING : SME_MSHR_ALLOC;
        mac[m_alloc_idx]    <= 1'b1;
        dirty[m_alloc_idx]  <= m_alloc_dirty;
        poison[m_alloc_idx] <= 1'b0;
        read_error[m_alloc_idx] <= 1'b0;
        deps[m_alloc_idx]   <= '0;
        unused[m_alloc_idx] <= 1'b0;
      end
      if (m_write) dirty[m_write_idx] <= 1'b1;
      if (m_release) state[m_release_idx] <= SME_MSHR_FREE;
    end
  end

  // Lines, levels and masks
  always_ff @(posedge clk) begin
    if (c_alloc) begin
      for (int unsigned j = 0; j < SME_CHAIN; j++) begin
        if (c_alloc_level[j]) begin
          line[c_alloc_idx[j]]  <= c_alloc_chain[j];
          level[c_alloc_idx[j]] <= sme_level_t'(j);
        end
      end
    end
    if (m_alloc) begin
      line[m_alloc_idx]  <= m_alloc_line;
      level[m_alloc_idx] <= '0;
      mask[m_alloc_idx]  <= m_alloc_mask;
    end

    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      if (r_valid && r_idx == SME_MSHR_W'(x) && mac[x] && !r_bad) mask[x] <= '1;
    end
    if (m_write) mask[m_write_idx][m_write_slot] <= 1'b1;
  end

  // Write selects per entry and MAC slot, and per version field for a bump. A slot write
  // can meet a fill or a move of its own entry and wins over both. Bumps go to verified
  // node lines and minors to verified counter lines, so neither meets another write in
  // one entry.
  logic          [SME_MSHRS-1:0][ SME_MAC_SLOTS-1:0] fill_slot;
  logic          [SME_MSHRS-1:0]                     move_entry;
  logic          [SME_MSHRS-1:0][ SME_MAC_SLOTS-1:0] write_slot;
  logic          [SME_MSHRS-1:0][SME_TREE_ARITY-1:0] bump_field;
  logic          [SME_MSHRS-1:0]                     bump_entry;
  logic          [SME_MSHRS-1:0][SME_PAGE_LINES-1:0] minor_field;
  logic                                              bump_land;
  sme_mshr_idx_t                                     bump_land_idx;
  logic          [          2:0]                     bump_land_slot;

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      move_entry[x] = m_move && m_move_idx == SME_MSHR_W'(x);
      bump_entry[x] = bump_land && bump_land_idx == SME_MSHR_W'(x);
      for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
        fill_slot[x][s] = r_valid && r_idx == SME_MSHR_W'(x) && !(mac[x] && r_bad) &&
            !(mac[x] && mask[x][s]);
        write_slot[x][s] = m_write && m_write_idx == SME_MSHR_W'(x) && m_write_slot == 3'(s);
      end
      for (int unsigned f = 0; f < SME_TREE_ARITY; f++) begin
        bump_field[x][f] = bump_entry[x] && bump_land_slot == 3'(f);
      end
      for (int unsigned f = 0; f < SME_PAGE_LINES; f++) begin
        minor_field[x][f] = c_write && c_write_idx == SME_MSHR_W'(x) &&
            c_write_slot == SME_PAGE_LINES_LOG2'(f);
      end
    end
  end

  // Bump. Bank C bumps the MSHR that its lookup hit, so the version is read with the
  // registered lookup index and not with the bump index, which comes late from D. The old
  // version is registered, and the new one lands a clock later, in bank C's R stage, so
  // neither the increment nor the late decision sits in front of the line data. A bump
  // of the same field in the clock after takes the landing version.
  logic              [SME_NODE_RSVD_LSB-1:0] bump_line;
  sme_version_t                              bump_read;
  sme_version_t                              bump_old;
  sme_version_t                              bump_value;
  sme_version_t                              bump_land_old;
  sme_version_ones_t                         bump_land_ones;

  always_comb begin
    bump_line = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      bump_line = bump_line |
          (data[x][SME_NODE_RSVD_LSB-1:0] & {SME_NODE_RSVD_LSB{c_look_idx == SME_MSHR_W'(x)}});
    end
    bump_read = bump_line[SME_VERSION_W*c_bump_slot+:SME_VERSION_W];
    bump_old  = bump_read;
    if (bump_land && bump_land_idx == c_look_idx && bump_land_slot == c_bump_slot) begin
      bump_old = bump_value;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      bump_land <= 1'b0;
    end else begin
      bump_land <= c_bump;
    end
    bump_land_idx  <= c_bump_idx;
    bump_land_slot <= c_bump_slot;
    bump_land_old  <= bump_old;
    bump_land_ones <= sme_version_ones(bump_old);
  end

  assign bump_value = sme_version_step(bump_land_old, bump_land_ones);
  assign c_bumped   = bump_value;

  // Data. The cells have no enable flop, so each bit is one AND-OR of its writers and its
  // own value, which maps smaller than a chain of muxes.
  sme_data_t write_line;
  sme_data_t bump_bus;
  sme_data_t minor_bus;
  assign write_line = {SME_MAC_SLOTS{m_write_value}};
  assign minor_bus  = sme_data_t'({SME_PAGE_LINES{c_write_minor}});
  assign bump_bus   = sme_data_t'({SME_TREE_ARITY{bump_value}});

  sme_data_t data_next[SME_MSHRS];

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      sme_data_t write_mask;
      sme_data_t bump_mask;
      sme_data_t move_mask;
      sme_data_t fill_mask;
      sme_data_t minor_mask;
      write_mask = '0;
      minor_mask = '0;
      bump_mask  = '0;
      fill_mask  = '0;
      for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
        write_mask[SME_MAC_SLOT_W*s+:SME_MAC_SLOT_W] = {SME_MAC_SLOT_W{write_slot[x][s]}};
        fill_mask[SME_MAC_SLOT_W*s+:SME_MAC_SLOT_W]  = {SME_MAC_SLOT_W{fill_slot[x][s]}};
      end
      for (int unsigned f = 0; f < SME_TREE_ARITY; f++) begin
        bump_mask[SME_VERSION_W*f+:SME_VERSION_W] = {SME_VERSION_W{bump_field[x][f]}};
      end
      for (int unsigned f = 0; f < SME_PAGE_LINES; f++) begin
        minor_mask[SME_CTR_MINOR_LSB+SME_MINOR_W*f+:SME_MINOR_W] = {SME_MINOR_W{minor_field[x][f]}};
      end
      move_mask = {SME_DATA_W{move_entry[x]}} & ~write_mask;
      fill_mask = fill_mask & ~write_mask & ~{SME_DATA_W{move_entry[x]}};
      data_next[x] = (data[x] & ~(write_mask | bump_mask | move_mask | fill_mask | minor_mask)) |
          (r_data & fill_mask) | (m_move_data & move_mask) | (write_line & write_mask) |
          (bump_bus & bump_mask) | (minor_bus & minor_mask);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) data[x] <= data_next[x];
  end

endmodule
