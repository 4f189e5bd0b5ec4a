// Metadata cache to tree walker: walk starts, MSHR status and data, installs,
// eviction walks and their parent bumps
interface sme_walk_if;
  import sme_pkg::*;
  import sme_meta_pkg::*;

  // Demand walk granted at lookup, seen three clocks later. Levels 0 to levels-1
  // are fetched into the listed MSHRs, and the highest takes its version from the anchor.
  logic                                 start_valid;
  logic           [     SME_WALK_W-1:0] start_walk;
  sme_page_t                            start_page;
  sme_level_t                           start_levels;
  sme_mshr_idx_t  [      SME_CHAIN-1:0] start_mshr;
  sme_anchor_e                          start_anchor;
  sme_mshr_idx_t                        start_anchor_mshr;
  sme_version_t                         start_version;
  logic           [      SME_WALKS-1:0] walk_done;

  // MSHR status and two data read ports
  logic           [      SME_MSHRS-1:0] mshr_arrived;
  logic           [      SME_MSHRS-1:0] mshr_poison;
  logic           [      SME_MSHRS-1:0] mshr_read_error;
  logic           [      SME_MSHRS-1:0] mshr_verified;
  logic           [      SME_MSHRS-1:0] mshr_failed;
  // Prefetched lines not yet met by a request, and lines that another walk is anchored on
  logic           [      SME_MSHRS-1:0] mshr_unused;
  logic           [      SME_MSHRS-1:0] mshr_held;
  sme_mshr_idx_t                        rd0_idx;
  sme_data_t                            rd0_data;
  sme_mshr_idx_t                        rd1_idx;
  sme_data_t                            rd1_data;

  // Check results of a whole chain, and the release of an anchor
  logic           [      SME_MSHRS-1:0] mshr_verify;
  logic           [      SME_MSHRS-1:0] mshr_fail;
  logic                                 release_valid;
  sme_mshr_idx_t                        release_mshr;

  // Install of a verified MSHR into bank C, acknowledged or refused at lookup
  logic                                 install_valid;
  logic                                 install_ready;
  sme_mshr_idx_t                        install_mshr;
  logic                                 install_ack;
  logic                                 install_nack;

  // Dirty counter line or node in the write-back buffer that needs an eviction walk
  logic                                 evict_valid;
  logic                                 evict_ready;
  sme_wb_idx_t                          evict_wb;
  sme_level_t                           evict_level;
  sme_page_t                            evict_page;

  // Parent bump of the victim at its first on-chip ancestor. Off-chip levels between
  // them are held as that walk's eviction buffers until release. A bump that meets
  // another walk's buffer answers with that walk (the holder) for a join.
  logic                                 bump_valid;
  logic                                 bump_ready;
  sme_evict_idx_t                       bump_walk;
  sme_level_t                           bump_level;
  sme_page_t                            bump_page;
  logic                                 bump_rsp_valid;
  sme_evict_idx_t                       bump_rsp_walk;
  sme_page_t                            bump_rsp_page;
  sme_bump_e                            bump_rsp_status;
  sme_level_t                           bump_rsp_anchor;
  sme_version_t                         bump_rsp_version;
  sme_evict_idx_t                       bump_rsp_holder;
  logic           [SME_EVICT_WALKS-1:0] evbuf_release;

  // Victim contents, its tag (the entry may then be sent) or its failure, and its B
  sme_wb_idx_t                          wb_rd_idx;
  sme_data_t                            wb_rd_data;
  logic                                 wb_hash_valid;
  sme_wb_idx_t                          wb_hash_idx;
  logic                                 wb_tag_valid;
  sme_wb_idx_t                          wb_tag_idx;
  sme_tag_t                             wb_tag;
  logic                                 wb_stuck_valid;
  sme_wb_idx_t                          wb_stuck_idx;
  logic                                 wb_b_valid;
  sme_wb_idx_t                          wb_b_idx;

  // Failed MAC fills and write-backs to the log, invalidation of the on-chip top, walker
  // busy
  logic                                 log_valid;
  sme_line_t                            log_line;
  logic                                 log_read_error;
  logic                                 wrerr_valid;
  logic                                 wrerr_ready;
  sme_line_t                            wrerr_line;
  logic                                 clear_top;
  logic                                 busy;

  // Something that a waiting eviction walk may wait for has changed
  logic                                 wake;

  modport cache(
      output start_valid,
      output start_walk,
      output start_page,
      output start_levels,
      output start_mshr,
      output start_anchor,
      output start_anchor_mshr,
      output start_version,
      input walk_done,
      output mshr_arrived,
      output mshr_poison,
      output mshr_read_error,
      output mshr_verified,
      output mshr_failed,
      output mshr_unused,
      output mshr_held,
      input rd0_idx,
      output rd0_data,
      input rd1_idx,
      output rd1_data,
      input mshr_verify,
      input mshr_fail,
      input release_valid,
      input release_mshr,
      input install_valid,
      output install_ready,
      input install_mshr,
      output install_ack,
      output install_nack,
      output evict_valid,
      input evict_ready,
      output evict_wb,
      output evict_level,
      output evict_page,
      input bump_valid,
      output bump_ready,
      input bump_walk,
      input bump_level,
      input bump_page,
      output bump_rsp_valid,
      output bump_rsp_walk,
      output bump_rsp_page,
      output bump_rsp_status,
      output bump_rsp_anchor,
      output bump_rsp_version,
      output bump_rsp_holder,
      input evbuf_release,
      input wb_rd_idx,
      output wb_rd_data,
      input wb_hash_valid,
      input wb_hash_idx,
      input wb_tag_valid,
      input wb_tag_idx,
      input wb_tag,
      input wb_stuck_valid,
      input wb_stuck_idx,
      output wb_b_valid,
      output wb_b_idx,
      output log_valid,
      output log_line,
      output log_read_error,
      output wrerr_valid,
      input wrerr_ready,
      output wrerr_line,
      output clear_top,
      input busy,
      output wake
  );

  modport walk(
      input start_valid,
      input start_walk,
      input start_page,
      input start_levels,
      input start_mshr,
      input start_anchor,
      input start_anchor_mshr,
      input start_version,
      output walk_done,
      input mshr_arrived,
      input mshr_poison,
      input mshr_read_error,
      input mshr_verified,
      input mshr_failed,
      input mshr_unused,
      input mshr_held,
      output rd0_idx,
      input rd0_data,
      output rd1_idx,
      input rd1_data,
      output mshr_verify,
      output mshr_fail,
      output release_valid,
      output release_mshr,
      output install_valid,
      input install_ready,
      output install_mshr,
      input install_ack,
      input install_nack,
      input evict_valid,
      output evict_ready,
      input evict_wb,
      input evict_level,
      input evict_page,
      output bump_valid,
      input bump_ready,
      output bump_walk,
      output bump_level,
      output bump_page,
      input bump_rsp_valid,
      input bump_rsp_walk,
      input bump_rsp_page,
      input bump_rsp_status,
      input bump_rsp_anchor,
      input bump_rsp_version,
      input bump_rsp_holder,
      output evbuf_release,
      output wb_rd_idx,
      input wb_rd_data,
      output wb_hash_valid,
      output wb_hash_idx,
      output wb_tag_valid,
      output wb_tag_idx,
      output wb_tag,
      output wb_stuck_valid,
      output wb_stuck_idx,
      input wb_b_valid,
      input wb_b_idx,
      input log_valid,
      input log_line,
      input log_read_error,
      input wrerr_valid,
      output wrerr_ready,
      input wrerr_line,
      input clear_top,
      output busy,
      input wake
  );
endinterface
