// Metadata cache and walk types and the carve-out geometry
package sme_meta_pkg;
  import sme_pkg::*;

  /* verilator lint_off UNUSEDPARAM */

  // Chain of one counter line and its nodes, level 0 is the counter line
  localparam int unsigned SME_CHAIN = SME_TREE_LEVELS_MAX + 1;
  localparam int unsigned SME_LEVEL_W = 3;
  localparam int unsigned SME_PAGE_W = SME_REGION_LOG2_MAX - SME_LINE_OFS_W - SME_PAGE_LINES_LOG2;
  localparam int unsigned SME_MSHR_W = $clog2(SME_MSHRS);
  localparam int unsigned SME_WALK_W = $clog2(SME_WALKS);
  localparam int unsigned SME_WB = 8;
  localparam int unsigned SME_WB_BANK = SME_WB / 2;
  localparam int unsigned SME_WB_W = $clog2(SME_WB);
  // Walk slots: one eviction walk per bank C write-back entry, the rest for demand walks
  localparam int unsigned SME_EVICT_WALKS = SME_WB_BANK;
  localparam int unsigned SME_DEMAND_WALKS = SME_WALKS - SME_EVICT_WALKS;
  localparam int unsigned SME_EVICT_W = $clog2(SME_EVICT_WALKS);
  localparam int unsigned SME_COLS = SME_DATA_W / 64;
  localparam int unsigned SME_TOP_W = $clog2(SME_TOP_VERSIONS);
  localparam int unsigned SME_CHECK_ID_W = 8;
  localparam int unsigned SME_DEPS_W = 4;

  typedef logic [SME_LEVEL_W-1:0] sme_level_t;
  typedef logic [SME_PAGE_W-1:0] sme_page_t;
  typedef logic [SME_MSHR_W-1:0] sme_mshr_idx_t;
  typedef logic [SME_WB_W-1:0] sme_wb_idx_t;
  typedef logic [SME_EVICT_W-1:0] sme_evict_idx_t;
  typedef logic [SME_VERSION_W-1:0] sme_version_t;
  typedef logic [SME_TAG_W-1:0] sme_tag_t;

  // Where a walk takes the version of its highest fetched line
  typedef enum logic [1:0] {
    SME_ANCHOR_WAY  = 2'd0,
    SME_ANCHOR_MSHR = 2'd1,
    SME_ANCHOR_TOP  = 2'd2
  } sme_anchor_e;

  // Result of an eviction walk's parent bump
  typedef enum logic [1:0] {
    SME_BUMP_OK   = 2'd0,
    SME_BUMP_WAIT = 2'd1,
    SME_BUMP_TOP  = 2'd2,
    SME_BUMP_JOIN = 2'd3
  } sme_bump_e;

  typedef enum logic [2:0] {
    SME_MSHR_FREE     = 3'd0,
    SME_MSHR_ALLOC    = 3'd1,
    SME_MSHR_FETCH    = 3'd2,
    SME_MSHR_ARRIVED  = 3'd3,
    SME_MSHR_VERIFIED = 3'd4,
    SME_MSHR_FAILED   = 3'd5,
    SME_MSHR_MOVING   = 3'd6
  } sme_mshr_state_e;

  typedef enum logic [2:0] {
    SME_WB_FREE     = 3'd0,
    SME_WB_FILLING  = 3'd1,
    SME_WB_NEEDWALK = 3'd2,
    SME_WB_WALKING  = 3'd3,
    SME_WB_SEND     = 3'd4,
    SME_WB_SENT     = 3'd5,
    SME_WB_STUCK    = 3'd6
  } sme_wb_state_e;


  // Region geometry, registered from the configuration
  typedef struct packed {
    sme_line_t                            mac_base;
    logic [SME_CHAIN-1:0][SME_LINE_W-1:0] level_base;
    sme_level_t                           levels;
    logic [SME_LINE_W-1:0]                index_mask;
  } sme_geom_t;

  // Geometry helpers read only the fields they need
  /* verilator lint_off UNUSEDSIGNAL */

  // Node levels: smallest n with pages / 8^n <= 64
  function automatic sme_level_t sme_levels_of(logic [2:0] size_sel);
    case (size_sel)
      3'd0: return sme_level_t'(4);
      3'd4: return sme_level_t'(6);
      default: return sme_level_t'(5);
    endcase
  endfunction

  function automatic sme_geom_t sme_geom_of(sme_cfg_t cfg);
    sme_geom_t   geom;
    int unsigned region_log2;
    sme_line_t   meta_line;
    sme_line_t   base;

    region_log2 = sme_region_log2(cfg.prot_size_sel);
    meta_line = SME_LINE_W'({cfg.meta_base, {(SME_REGION_LOG2_MIN - 2 - SME_LINE_OFS_W) {1'b0}}});
    geom.mac_base = meta_line;
    geom.index_mask = (SME_LINE_W'(1) << (region_log2 - SME_LINE_OFS_W)) - SME_LINE_W'(1);
    geom.levels = sme_levels_of(cfg.prot_size_sel);
    base = meta_line + (SME_LINE_W'(1) << (region_log2 - 9));
    for (int unsigned level = 0; level < SME_CHAIN; level++) begin
      geom.level_base[level] = base;
      base = base + (SME_LINE_W'(1) << (region_log2 - 12 - 3 * level));
    end
    return geom;
  endfunction

  // Line of the chain at one level for a page (or a pseudo page of a node)
  function automatic sme_line_t sme_chain_line(sme_geom_t geom, sme_page_t page,
                                               int unsigned level);
    return geom.level_base[level] + SME_LINE_W'(page >> (3 * level));
  endfunction

  // Version slot of a child within its parent
  function automatic logic [2:0] sme_child_slot(sme_page_t page, int unsigned child_level);
    return 3'(page >> (3 * child_level));
  endfunction

  function automatic sme_version_t sme_node_version(sme_data_t node, logic [2:0] slot);
    return node[SME_VERSION_W*slot+:SME_VERSION_W];
  endfunction

  function automatic sme_data_t sme_node_bump(sme_data_t node, logic [2:0] slot);
    sme_data_t bumped;
    bumped = node;
    bumped[SME_VERSION_W*slot+:SME_VERSION_W] = node[SME_VERSION_W*slot+:SME_VERSION_W] + 1'b1;
    return bumped;
  endfunction

  // Version plus one, each carry from its own AND tree, because a ripple carry over the
  // whole version does not fit the clock
  function automatic sme_version_t sme_version_next(sme_version_t version);
    sme_version_t carry;
    for (int unsigned b = 0; b < SME_VERSION_W; b++) begin
      carry[b] = &(version | ~((SME_VERSION_W'(1) << b) - 1'b1));
    end
    return version ^ carry;
  endfunction

  // Version plus one in two levels. The flags of the bytes that are all ones are taken
  // from a register, so the carry into a bit is a few gates deep. Left to itself, mapping
  // shares the AND trees of sme_version_next into one ripple chain.
  // The top byte carries into nothing, so only the bytes below it get a flag.
  localparam int unsigned SME_VERSION_BYTES = SME_VERSION_W / 8;
  typedef logic [SME_VERSION_BYTES-2:0] sme_version_ones_t;

  function automatic sme_version_ones_t sme_version_ones(sme_version_t version);
    sme_version_ones_t ones;
    for (int unsigned g = 0; g < SME_VERSION_BYTES - 1; g++) ones[g] = &version[8*g+:8];
    return ones;
  endfunction

  function automatic sme_version_t sme_version_step(sme_version_t version, sme_version_ones_t ones);
    sme_version_t carry;
    for (int unsigned b = 0; b < SME_VERSION_W; b++) begin
      carry[b] = 1'b1;
      for (int unsigned g = 0; g < b / 8; g++) carry[b] = carry[b] & ones[g];
      for (int unsigned k = 8 * (b / 8); k < b; k++) carry[b] = carry[b] & version[k];
    end
    return version ^ carry;
  endfunction

  // J0 of a metadata tag: line address, version, six zero bits, then counter 1
  function automatic sme_block_t sme_meta_j0(sme_line_t line, sme_version_t version);
    logic [SME_IV_W-1:0] iv;
    sme_block_t block;
    iv = {line, version, 6'd0};
    for (int unsigned b = 0; b < 12; b++) begin
      block[8*b+:8] = iv[SME_IV_W-1-8*b-:8];
    end
    block[127:96] = 32'h0100_0000;
    return block;
  endfunction

  // Reserved bits of a counter line (455 to 442) or a node (455 to 448)
  function automatic logic sme_meta_reserved_bad(
      logic [SME_META_TAG_LSB-1:SME_CTR_RSVD_LSB] reserved, sme_level_t level);
    if (level == '0) return reserved != '0;
    return reserved[SME_META_TAG_LSB-1:SME_NODE_RSVD_LSB] != '0;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on UNUSEDPARAM */

endpackage
