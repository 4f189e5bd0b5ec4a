// Widths, fields and types shared by every unit
package sme_pkg;

  // Not every constant has a user in every build, so unused ones are not flagged
  /* verilator lint_off UNUSEDPARAM */

  // Bus and line
  localparam int unsigned SME_DATA_W = 512;
  localparam int unsigned SME_STRB_W = SME_DATA_W / 8;
  localparam int unsigned SME_ADDR_W = 40;
  localparam int unsigned SME_LINE_OFS_W = 6;
  localparam int unsigned SME_LINE_W = SME_ADDR_W - SME_LINE_OFS_W;
  localparam int unsigned SME_AXI_ID_W = 16;
  localparam int unsigned SME_LEN_W = 8;
  localparam int unsigned SME_SIZE_W = 3;
  localparam int unsigned SME_BURST_W = 2;
  localparam int unsigned SME_RESP_W = 2;
  localparam int unsigned SME_LINE_SIZE_LOG2 = 6;
  localparam int unsigned SME_PAGE_LINES_LOG2 = 6;
  localparam int unsigned SME_PAGE_LINES = 1 << SME_PAGE_LINES_LOG2;

  // Key IDs
  localparam int unsigned SME_KEYID_W = 7;
  localparam int unsigned SME_MAX_KEYS = 1 << SME_KEYID_W;
  localparam int unsigned SME_KEY_W = 256;

  // Cipher
  localparam int unsigned SME_BLOCK_W = 128;
  localparam int unsigned SME_LINE_BLOCKS = SME_DATA_W / SME_BLOCK_W;
  localparam int unsigned SME_AES_ROUNDS = 14;
  // Grant to result, including the key read and the initial key addition
  localparam int unsigned SME_AES_LAT = SME_AES_ROUNDS + 2;
  localparam int unsigned SME_HPOW_N = 6;

  // Tracker and DRAM side
  localparam int unsigned SME_TRK_MAX = 128;
  localparam int unsigned SME_TRK_IDX_W = 7;
  localparam int unsigned SME_DRAM_IDX_W = 7;
  localparam int unsigned SME_DRAM_CLASS_W = 2;
  localparam int unsigned SME_DRAM_ID_W = SME_DRAM_CLASS_W + SME_DRAM_IDX_W;
  localparam int unsigned SME_DRAM_READS = 96;
  localparam int unsigned SME_DRAM_READS_META = 8;
  localparam int unsigned SME_PWT_MAX = 128;

  // GCM fields
  localparam int unsigned SME_LINE_INDEX_W = 28;
  localparam int unsigned SME_MAJOR_W = 58;
  localparam int unsigned SME_MINOR_W = 6;
  localparam int unsigned SME_TAG_W = 56;
  localparam int unsigned SME_VERSION_W = 56;
  localparam int unsigned SME_IV_W = 96;
  localparam int unsigned SME_TREE_ARITY = 8;
  localparam int unsigned SME_TOP_VERSIONS = 64;
  localparam int unsigned SME_TREE_LEVELS_MAX = 6;

  // Metadata cache and walks
  localparam int unsigned SME_META_KB_MAX = 64;
  localparam int unsigned SME_META_WAYS = 8;
  localparam int unsigned SME_MSHRS = 32;
  localparam int unsigned SME_MSHRS_WALK = 7;
  localparam int unsigned SME_WALKS = 8;

  // Counter line layout
  localparam int unsigned SME_CTR_MINOR_LSB = 0;
  localparam int unsigned SME_CTR_MAJOR_LSB = SME_PAGE_LINES * SME_MINOR_W;
  localparam int unsigned SME_CTR_RSVD_LSB = SME_CTR_MAJOR_LSB + SME_MAJOR_W;
  localparam int unsigned SME_META_TAG_LSB = SME_DATA_W - SME_TAG_W;

  // Tree node layout
  localparam int unsigned SME_NODE_RSVD_LSB = SME_TREE_ARITY * SME_VERSION_W;

  // MAC line layout, one 64-bit slot per data line
  localparam int unsigned SME_MAC_SLOT_W = 64;
  localparam int unsigned SME_MAC_SLOTS = SME_DATA_W / SME_MAC_SLOT_W;
  localparam int unsigned SME_MAC_KEYID_LSB = SME_TAG_W;
  localparam int unsigned SME_MAC_RSVD_BIT = SME_MAC_SLOT_W - 1;

  // Region limits, as log2 of bytes
  localparam int unsigned SME_REGION_LOG2_MIN = 30;
  localparam int unsigned SME_REGION_LOG2_MAX = 34;

  typedef logic [SME_DATA_W-1:0] sme_data_t;
  typedef logic [SME_STRB_W-1:0] sme_strb_t;
  typedef logic [SME_ADDR_W-1:0] sme_addr_t;
  typedef logic [SME_LINE_W-1:0] sme_line_t;
  typedef logic [SME_AXI_ID_W-1:0] sme_axi_id_t;
  typedef logic [SME_KEYID_W-1:0] sme_keyid_t;
  typedef logic [SME_KEY_W-1:0] sme_key_t;
  typedef logic [SME_BLOCK_W-1:0] sme_block_t;
  typedef logic [SME_TRK_IDX_W-1:0] sme_trk_idx_t;
  typedef logic [SME_DRAM_IDX_W-1:0] sme_dram_idx_t;
  typedef logic [SME_DRAM_ID_W-1:0] sme_dram_id_t;

  typedef enum logic [1:0] {
    SME_MODE_OFF    = 2'd0,
    SME_MODE_BYPASS = 2'd1,
    SME_MODE_XTS    = 2'd2,
    SME_MODE_GCM    = 2'd3
  } sme_mode_e;

  typedef enum logic [1:0] {
    SME_BURST_FIXED = 2'd0,
    SME_BURST_INCR  = 2'd1,
    SME_BURST_WRAP  = 2'd2,
    SME_BURST_RSVD  = 2'd3
  } sme_burst_e;

  typedef enum logic [1:0] {
    SME_RESP_OKAY   = 2'd0,
    SME_RESP_EXOKAY = 2'd1,
    SME_RESP_SLVERR = 2'd2,
    SME_RESP_DECERR = 2'd3
  } sme_resp_e;

  typedef enum logic [1:0] {
    SME_DCLASS_DATA  = 2'd0,
    SME_DCLASS_MSHR  = 2'd1,
    SME_DCLASS_EVICT = 2'd2,
    SME_DCLASS_REKEY = 2'd3
  } sme_dclass_e;

  typedef enum logic [1:0] {
    SME_AREA_PLAIN = 2'd0,
    SME_AREA_PROT  = 2'd1,
    SME_AREA_META  = 2'd2
  } sme_area_e;

  // Why a burst is refused at the slave port
  typedef enum logic [2:0] {
    SME_REJ_NONE     = 3'd0,
    SME_REJ_KEYID    = 3'd1,
    SME_REJ_AREA     = 3'd2,
    SME_REJ_SHAPE    = 3'd3,
    SME_REJ_LOCKDOWN = 3'd4
  } sme_reject_e;

  // Error log classes
  typedef enum logic [3:0] {
    SME_LOG_NONE        = 4'd0,
    SME_LOG_PROTOCOL    = 4'd1,
    SME_LOG_DATA_TAG    = 4'd2,
    SME_LOG_CTR_TAG     = 4'd3,
    SME_LOG_NODE_TAG    = 4'd4,
    SME_LOG_DATA_POISON = 4'd5,
    SME_LOG_META_POISON = 4'd6,
    SME_LOG_DRAM_RDERR  = 4'd7,
    SME_LOG_DRAM_WRERR  = 4'd8,
    SME_LOG_REKEY_TAG   = 4'd9,
    SME_LOG_REKEY_KEY   = 4'd10,
    SME_LOG_EVICT_FAIL  = 4'd11,
    SME_LOG_META_WRERR  = 4'd12
  } sme_log_class_e;

  // Key port
  typedef enum logic [2:0] {
    SME_KCMD_NOP             = 3'd0,
    SME_KCMD_LOAD_DATA       = 3'd1,
    SME_KCMD_LOAD_TWEAK      = 3'd2,
    SME_KCMD_COMMIT          = 3'd3,
    SME_KCMD_COMMIT_INTERNAL = 3'd4,
    SME_KCMD_ZEROIZE         = 3'd5
  } sme_key_cmd_e;

  typedef enum logic [2:0] {
    SME_KSTAT_OK         = 3'd0,
    SME_KSTAT_BAD_CMD    = 3'd1,
    SME_KSTAT_BAD_KEYID  = 3'd2,
    SME_KSTAT_NOT_STAGED = 3'd3,
    SME_KSTAT_NOT_BUILT  = 3'd4,
    SME_KSTAT_IN_USE     = 3'd5
  } sme_key_status_e;

  // Key material read from the key table
  typedef enum logic [1:0] {
    SME_KSEL_ENC   = 2'd0,
    SME_KSEL_DEC   = 2'd1,
    SME_KSEL_TWEAK = 2'd2
  } sme_key_sel_e;

  // Region configuration, as the registers hold it
  typedef struct packed {
    logic                                      valid;
    logic [SME_ADDR_W-1:SME_REGION_LOG2_MIN]   prot_base;
    logic [2:0]                                prot_size_sel;
    logic [SME_ADDR_W-1:SME_REGION_LOG2_MIN-2] meta_base;
    logic                                      built;
    logic                                      building;
    logic                                      lockdown;
    // Metadata reads can happen: a key ID in GCM mode, or a build or re-encryption running
    logic                                      meta_reads;
  } sme_cfg_t;

  // Metadata line kinds, as they sit in the carve-out
  typedef enum logic [1:0] {
    SME_META_MAC  = 2'd0,
    SME_META_CTR  = 2'd1,
    SME_META_NODE = 2'd2
  } sme_meta_kind_e;

  // One read line from the slave port
  typedef struct packed {
    sme_line_t   line;
    sme_keyid_t  keyid;
    sme_mode_e   mode;
    sme_axi_id_t axi_id;
    logic        last;
    logic        reject;
  } sme_rd_req_t;

  // One write line from the slave port
  typedef struct packed {
    sme_line_t   line;
    sme_keyid_t  keyid;
    sme_mode_e   mode;
    sme_axi_id_t axi_id;
    logic        first;
    logic        last;
    logic        reject;
    logic        drop;
    logic        poison;
    sme_strb_t   strb;
    sme_data_t   data;
  } sme_wr_req_t;

  // Protected region size in bytes, log2, from its register field
  function automatic int unsigned sme_region_log2(logic [2:0] size_sel);
    return SME_REGION_LOG2_MIN + int'(size_sel);
  endfunction

  // GCM counter block IV || count in bus byte order
  function automatic sme_block_t sme_ctr_block(logic [SME_IV_W-1:0] iv, logic [31:0] count);
    logic [SME_BLOCK_W-1:0] value;
    sme_block_t block;
    value = {iv, count};
    for (int unsigned k = 0; k < SME_BLOCK_W / 8; k++) begin
      block[8*k+:8] = value[SME_BLOCK_W-8-8*k+:8];
    end
    return block;
  endfunction

  /* verilator lint_on UNUSEDPARAM */

endpackage
