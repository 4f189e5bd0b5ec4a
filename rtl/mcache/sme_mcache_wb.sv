// Write-back buffer (entries 0 to 3 for bank C, 4 to 7 for bank M) and the eviction
// walks' ancestor buffers. Lookups compare in flops and return one clock later.
module sme_mcache_wb
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Lookups
    input  sme_line_t      c_look_line,
    output logic           c_look_hit,
    output sme_wb_idx_t    c_look_idx,
    output logic           c_look_evb,
    output sme_evict_idx_t c_look_evb_walk,
    input  sme_line_t      m_look_line,
    output logic           m_look_hit,
    output sme_wb_idx_t    m_look_idx,

    // Free entries of each bank, lowest first
    output logic        c_room,
    output sme_wb_idx_t c_new,
    output logic        m_room,
    output sme_wb_idx_t m_new,

    // Victims of bank C and bank M, and their contents a few clocks later
    input logic              c_alloc,
    input sme_wb_idx_t       c_alloc_idx,
    input sme_line_t         c_alloc_line,
    input sme_level_t        c_alloc_level,
    input sme_page_t         c_alloc_page,
    input logic              c_fill,
    input sme_wb_idx_t       c_fill_idx,
    input sme_data_t         c_fill_data,
    input logic              m_alloc,
    input sme_wb_idx_t       m_alloc_idx,
    input sme_line_t         m_alloc_line,
    input logic        [7:0] m_alloc_mask,
    input logic              m_fill,
    input sme_wb_idx_t       m_fill_idx,
    input sme_data_t         m_fill_data,

    // MAC slot write into an unsent bank M entry, which wins over the fill of its clock
    input logic                             m_write,
    input sme_wb_idx_t                      m_write_idx,
    input logic        [               2:0] m_write_slot,
    input logic        [SME_MAC_SLOT_W-1:0] m_write_value,

    // Parent bump in an unsent entry, and the eviction buffers that a bump claims one
    // level at a time for its walk and drops again if it has to wait
    input logic                                 c_bump,
    input sme_wb_idx_t                          c_bump_idx,
    input logic           [                2:0] c_bump_slot,
    input sme_evict_idx_t                       evb_walk,
    input logic           [      SME_CHAIN-1:0] evb_alloc,
    input sme_line_t                            evb_line,
    input logic           [      SME_CHAIN-1:0] evb_drop,
    input logic           [SME_EVICT_WALKS-1:0] evb_release,

    // Eviction walk
    input logic        evict_take,
    input sme_wb_idx_t evict_idx,
    input logic        hash_valid,
    input sme_wb_idx_t hash_idx,
    input logic        tag_valid,
    input sme_wb_idx_t tag_idx,
    input sme_tag_t    tag,
    input logic        stuck_valid,
    input sme_wb_idx_t stuck_idx,

    // DRAM
    input logic        send_take,
    input sme_wb_idx_t send_idx,
    input logic        b_valid,
    input sme_wb_idx_t b_idx,
    input logic        b_error,

    // Failed write-backs waiting for their log entry
    output logic        error_valid,
    output sme_wb_idx_t error_pick,
    input  logic        error_take,

    output sme_wb_state_e              state      [SME_WB],
    output sme_line_t                  line       [SME_WB],
    output sme_level_t                 level      [SME_WB],
    output sme_page_t                  page       [SME_WB],
    output sme_data_t                  data       [SME_WB],
    output logic          [       7:0] mask       [SME_WB],
    output logic          [SME_WB-1:0] ok,
    output logic          [SME_WB-1:0] hashed,
    output logic                       evict_valid,
    output sme_wb_idx_t                evict_pick,
    output logic                       send_valid,
    output sme_wb_idx_t                send_pick,
    output logic                       any_sent,
    output sme_version_t               c_bumped
);

  logic      [SME_CHAIN-1:0] e_valid[SME_EVICT_WALKS];
  sme_line_t                 e_line [SME_EVICT_WALKS] [SME_CHAIN];
  logic      [   SME_WB-1:0] failed;
  logic      [   SME_WB-1:0] free;

  always_comb begin
    c_room = 1'b0;
    c_new = '0;
    m_room = 1'b0;
    m_new = '0;
    evict_valid = 1'b0;
    evict_pick = '0;
    send_valid = 1'b0;
    send_pick = '0;
    any_sent = 1'b0;
    error_valid = 1'b0;
    error_pick = '0;
    for (int e = SME_WB - 1; e >= 0; e--) begin
      free[e] = (state[e] == SME_WB_FREE);
      if (free[e] && !failed[e] && e < int'(SME_WB_BANK)) begin
        c_room = 1'b1;
        c_new  = sme_wb_idx_t'(e);
      end
      if (free[e] && !failed[e] && e >= int'(SME_WB_BANK)) begin
        m_room = 1'b1;
        m_new  = sme_wb_idx_t'(e);
      end
      if (state[e] == SME_WB_NEEDWALK && ok[e]) begin
        evict_valid = 1'b1;
        evict_pick  = sme_wb_idx_t'(e);
      end
      if (state[e] == SME_WB_SEND) begin
        send_valid = 1'b1;
        send_pick  = sme_wb_idx_t'(e);
      end
      if (state[e] == SME_WB_SENT) any_sent = 1'b1;
      if (failed[e]) begin
        error_valid = 1'b1;
        error_pick  = sme_wb_idx_t'(e);
      end
    end
  end

  // Lookups
  always_ff @(posedge clk) begin
    c_look_hit <= 1'b0;
    c_look_idx <= '0;
    for (int unsigned e = 0; e < SME_WB_BANK; e++) begin
      if (!free[e] && line[e] == c_look_line) begin
        c_look_hit <= 1'b1;
        c_look_idx <= sme_wb_idx_t'(e);
      end
    end
    c_look_evb <= 1'b0;
    c_look_evb_walk <= '0;
    for (int unsigned v = 0; v < SME_EVICT_WALKS; v++) begin
      for (int unsigned j = 1; j < SME_CHAIN; j++) begin
        if (e_valid[v][j] && e_line[v][j] == c_look_line) begin
          c_look_evb <= 1'b1;
          c_look_evb_walk <= sme_evict_idx_t'(v);
        end
      end
    end
    m_look_hit <= 1'b0;
    m_look_idx <= '0;
    for (int unsigned e = SME_WB_BANK; e < SME_WB; e++) begin
      if (!free[e] && line[e] == m_look_line) begin
        m_look_hit <= 1'b1;
        m_look_idx <= sme_wb_idx_t'(e);
      end
    end
  end

  // Control state
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned e = 0; e < SME_WB; e++) begin
        state[e] <= SME_WB_FREE;
      end
      ok <= '0;
      hashed <= '0;
      for (int unsigned v = 0; v < SME_EVICT_WALKS; v++) begin
        e_valid[v] <= '0;
      end
    end else begin
      if (c_alloc) begin
        state[c_alloc_idx] <= SME_WB_FILLING;
        ok[c_alloc_idx] <= 1'b0;
        hashed[c_alloc_idx] <= 1'b0;
      end
      if (c_fill) begin
        state[c_fill_idx] <= SME_WB_NEEDWALK;
        ok[c_fill_idx] <= 1'b1;
      end
      if (m_alloc) begin
        state[m_alloc_idx] <= SME_WB_FILLING;
        ok[m_alloc_idx] <= 1'b0;
      end
      if (m_fill) begin
        state[m_fill_idx] <= SME_WB_SEND;
        ok[m_fill_idx] <= 1'b1;
      end
      if (evict_take) state[evict_idx] <= SME_WB_WALKING;
      if (hash_valid) hashed[hash_idx] <= 1'b1;
      if (tag_valid) state[tag_idx] <= SME_WB_SEND;
      if (stuck_valid) state[stuck_idx] <= SME_WB_STUCK;
      if (send_take) state[send_idx] <= SME_WB_SENT;
      if (b_valid) state[b_idx] <= SME_WB_FREE;

      for (int unsigned v = 0; v < SME_EVICT_WALKS; v++) begin
        if (evb_release[v]) begin
          e_valid[v] <= '0;
        end else if (evb_walk == sme_evict_idx_t'(v)) begin
          e_valid[v] <= (e_valid[v] & ~evb_drop) | evb_alloc;
        end
      end
    end
  end

  // An entry whose B came back with an error keeps its line and is not given out again
  // until its log entry is taken, so no error is lost however long the log is busy. The
  // flags outlive an invalidation, which does not touch the lines.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      failed <= '0;
    end else begin
      if (error_take) failed[error_pick] <= 1'b0;
      if (b_valid && b_error) failed[b_idx] <= 1'b1;
    end
  end

  // Lines
  always_ff @(posedge clk) begin
    if (c_alloc) begin
      line[c_alloc_idx]  <= c_alloc_line;
      level[c_alloc_idx] <= c_alloc_level;
      page[c_alloc_idx]  <= c_alloc_page;
      mask[c_alloc_idx]  <= '1;
    end
    if (m_alloc) begin
      line[m_alloc_idx]  <= m_alloc_line;
      level[m_alloc_idx] <= '0;
      page[m_alloc_idx]  <= '0;
      mask[m_alloc_idx]  <= m_alloc_mask;
    end
    if (m_write) mask[m_write_idx][m_write_slot] <= 1'b1;
    for (int unsigned j = 1; j < SME_CHAIN; j++) begin
      if (evb_alloc[j]) e_line[evb_walk][j] <= evb_line;
    end
  end

  // Data, written per entry, version field and tag as AND-OR terms of one-hot selects. Each
  // bank fills only its own half. A fill, a bump and a new tag each need their own state of
  // the entry, so they never meet.
  logic              [SME_NODE_RSVD_LSB-1:0] bump_line;
  sme_version_t                              bump_read;
  sme_version_t                              bump_old;
  sme_version_t                              bump_value;
  logic                                      bump_land;
  sme_wb_idx_t                               bump_land_idx;
  logic              [                  2:0] bump_land_slot;
  sme_version_t                              bump_land_old;
  sme_version_ones_t                         bump_land_ones;

  // Bank C bumps the entry that its lookup hit, so the version is read with the registered
  // lookup index. The old version is registered and the new one lands a clock later, in
  // bank C's R stage, to keep the late slot and the increment apart. The walk reads the
  // entry for its tag only after the AES pass that its hash starts, so it never sees the
  // line between the decision and the landing. A bump of the same field in the clock
  // after takes the landing version.
  always_comb begin
    bump_line = '0;
    for (int unsigned e = 0; e < SME_WB; e++) begin
      bump_line = bump_line | (data[e][SME_NODE_RSVD_LSB-1:0] &
          {SME_NODE_RSVD_LSB{c_look_idx == sme_wb_idx_t'(e)}});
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

  sme_data_t bump_bus;
  sme_data_t tag_bus;
  sme_data_t data_next[SME_WB];
  assign bump_bus = sme_data_t'({SME_TREE_ARITY{bump_value}});
  assign tag_bus  = {tag, SME_META_TAG_LSB'(0)};

  always_comb begin
    for (int unsigned e = 0; e < SME_WB; e++) begin
      sme_data_t fill_mask;
      sme_data_t bump_mask;
      sme_data_t tag_mask;
      sme_data_t fill_data;
      sme_data_t write_mask;
      write_mask = '0;
      if (e < SME_WB_BANK) begin
        fill_mask = {SME_DATA_W{c_fill && c_fill_idx == sme_wb_idx_t'(e)}};
        fill_data = c_fill_data;
      end else begin
        fill_mask = {SME_DATA_W{m_fill && m_fill_idx == sme_wb_idx_t'(e)}};
        fill_data = m_fill_data;
        for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
          write_mask[SME_MAC_SLOT_W*s+:SME_MAC_SLOT_W] = {SME_MAC_SLOT_W{
            m_write && m_write_idx == sme_wb_idx_t'(e) && m_write_slot == 3'(s)
          }};
        end
        fill_mask = fill_mask & ~write_mask;
      end
      bump_mask = '0;
      for (int unsigned f = 0; f < SME_TREE_ARITY; f++) begin
        bump_mask[SME_VERSION_W*f+:SME_VERSION_W] =
            {SME_VERSION_W{bump_land && bump_land_idx == sme_wb_idx_t'(e) &&
                           bump_land_slot == 3'(f)}};
      end
      tag_mask = {{SME_TAG_W{tag_valid && tag_idx == sme_wb_idx_t'(e)}}, SME_META_TAG_LSB'(0)};
      data_next[e] = (data[e] & ~(fill_mask | bump_mask | tag_mask | write_mask)) |
          (fill_data & fill_mask) | (bump_bus & bump_mask) | (tag_bus & tag_mask) |
          ({SME_MAC_SLOTS{m_write_value}} & write_mask);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < SME_WB; e++) data[e] <= data_next[e];
  end

endmodule
