// Metadata cache. Bank C holds counter lines and tree nodes, bank M holds MAC lines,
// each 8-way with half of the capacity and one access per clock. Both banks share the
// MSHR file, the write-back buffer and one DRAM port, and requests that must wait are
// kept in each bank's wait lists. This level holds the geometry, the invalidation of a
// region build, and the wiring.
module sme_mcache
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned META_KB = SME_META_KB_MAX
) (
    input logic clk,
    input logic rst_n,

    sme_cfg_if.dst      cfg,
    sme_run_if.dst      run,
    sme_meta_if.cache   meta,
    sme_inval_if.cache  inval,
    sme_dram_if.client  dram,
    sme_walk_if.cache   walk,
    sme_stat_if.cache   stat,
    sme_keyctl_if.cache keyctl,

    // Pins of counter lines waiting for re-encryption
    input logic      pin_enable,
    input logic      unpin_valid,
    input sme_line_t unpin_line
);

  localparam int unsigned ENTRY_W = meta.ENTRY_W;
  localparam int unsigned CNT_W = $clog2(SME_MSHRS + 1);

  sme_geom_t geom;
  always_ff @(posedge clk) begin
    geom <= sme_geom_of(cfg.cfg);
  end

  logic enable;
  logic enable_trk;
  logic inval_clear;
  assign enable = run.run;
  assign enable_trk = run.run && !inval.req;

  // ---------------------------------------------------------------------------------
  // Signals between the parts

  // MSHR file
  sme_mshr_state_e                                      m_state            [SME_MSHRS];
  sme_line_t                                            m_line             [SME_MSHRS];
  logic            [     SME_MSHRS-1:0]                 m_mac;
  sme_level_t                                           m_level            [SME_MSHRS];
  sme_data_t                                            m_data             [SME_MSHRS];
  logic            [               7:0]                 m_mask             [SME_MSHRS];
  sme_version_t                                         m_bumped;
  logic            [     SME_MSHRS-1:0]                 m_dirty;
  logic            [     SME_MSHRS-1:0]                 m_unused;
  logic            [     SME_MSHRS-1:0]                 m_poison;
  logic            [     SME_MSHRS-1:0]                 m_read_error;
  logic            [    SME_DEPS_W-1:0]                 m_deps             [SME_MSHRS];
  logic            [     SME_MSHRS-1:0]                 m_free;
  logic            [     SME_MSHRS-1:0]                 m_failed;
  logic            [     SME_MSHRS-1:0]                 m_alloc_state;
  logic                                                 m_all_free;
  logic                                                 m_freed;
  logic                                                 mc_hit;
  sme_mshr_idx_t                                        mc_idx;
  logic                                                 mm_hit;
  sme_mshr_idx_t                                        mm_idx;
  logic            [     SME_CHAIN-1:0]                 mc_pick_valid;
  logic            [     SME_CHAIN-1:0][SME_MSHR_W-1:0] mc_pick;
  logic                                                 mc_pick_fresh;
  logic            [         CNT_W-1:0]                 mc_avail;
  logic                                                 mm_pick_valid;
  sme_mshr_idx_t                                        mm_pick;
  logic                                                 mm_room;

  // Write-back buffer
  sme_wb_state_e                                        w_state            [   SME_WB];
  sme_line_t                                            w_line             [   SME_WB];
  sme_level_t                                           w_level            [   SME_WB];
  sme_page_t                                            w_page             [   SME_WB];
  sme_data_t                                            w_data             [   SME_WB];
  logic            [               7:0]                 w_mask             [   SME_WB];
  sme_version_t                                         w_bumped;
  logic            [        SME_WB-1:0]                 w_ok;
  logic            [        SME_WB-1:0]                 w_hashed;
  logic                                                 wc_hit;
  sme_wb_idx_t                                          wc_idx;
  logic                                                 wc_evb;
  sme_evict_idx_t                                       wc_evb_walk;
  logic                                                 wm_hit;
  sme_wb_idx_t                                          wm_idx;
  logic                                                 wc_room;
  sme_wb_idx_t                                          wc_new;
  logic                                                 wm_room;
  sme_wb_idx_t                                          wm_new;
  logic                                                 w_evict_valid;
  sme_wb_idx_t                                          w_evict_pick;
  logic                                                 w_send_valid;
  sme_wb_idx_t                                          w_send_pick;
  logic                                                 w_any_sent;

  // Bank C
  sme_line_t                                            c_look;
  logic                                                 c_alloc;
  logic            [     SME_CHAIN-1:0]                 c_alloc_level;
  logic            [     SME_CHAIN-1:0][SME_MSHR_W-1:0] c_alloc_idx;
  sme_line_t                                            c_alloc_chain      [SME_CHAIN];
  logic            [         CNT_W-1:0]                 c_reserved;
  logic                                                 c_dep;
  sme_mshr_idx_t                                        c_dep_idx;
  logic                                                 c_install;
  sme_mshr_idx_t                                        c_l_mshr;
  logic                                                 c_mshr_bump;
  sme_mshr_idx_t                                        c_mshr_bump_idx;
  logic                                                 c_wb_bump;
  sme_wb_idx_t                                          c_wb_bump_idx;
  logic            [               2:0]                 c_bump_slot;
  logic            [     SME_CHAIN-1:0]                 c_evb_alloc;
  sme_evict_idx_t                                       c_evb_walk;
  sme_line_t                                            c_evb_line;
  logic            [     SME_CHAIN-1:0]                 c_evb_drop;
  logic                                                 c_wb_alloc;
  sme_line_t                                            c_wb_line;
  sme_level_t                                           c_wb_level;
  sme_page_t                                            c_wb_page;
  logic                                                 c_wb_fill;
  sme_wb_idx_t                                          c_wb_fill_idx;
  sme_data_t                                            c_wb_fill_data;
  logic                                                 c_busy;
  logic                                                 c_mshr_write;
  sme_mshr_idx_t                                        c_mshr_write_idx;
  logic            [               5:0]                 c_mshr_write_slot;
  logic            [               5:0]                 c_mshr_write_minor;
  logic            [     SME_MSHRS-1:0]                 c_mshr_hold;
  logic            [     SME_WALKS-1:0]                 walk_busy;
  logic                                                 c_pf_issue;
  logic                                                 c_pf_drop;
  logic                                                 c_mshr_use;
  sme_mshr_idx_t                                        c_mshr_use_idx;
  logic                                                 c_first_used;
  logic                                                 pf_allow;

  // Bank M
  sme_line_t                                            b_look;
  logic                                                 b_alloc;
  sme_mshr_idx_t                                        b_alloc_idx;
  logic                                                 b_alloc_move;
  sme_line_t                                            b_alloc_line;
  logic            [               7:0]                 b_alloc_mask;
  logic                                                 b_alloc_dirty;
  logic                                                 b_move;
  sme_mshr_idx_t                                        b_move_idx;
  sme_data_t                                            b_move_data;
  logic                                                 b_mshr_write;
  sme_mshr_idx_t                                        b_mshr_write_idx;
  logic            [               2:0]                 b_write_slot;
  logic            [SME_MAC_SLOT_W-1:0]                 b_write_value;
  logic                                                 b_release;
  sme_mshr_idx_t                                        b_release_idx;
  logic                                                 b_wb_alloc;
  sme_line_t                                            b_wb_line;
  logic            [               7:0]                 b_wb_mask;
  logic                                                 b_wb_fill;
  sme_wb_idx_t                                          b_wb_fill_idx;
  sme_data_t                                            b_wb_fill_data;
  logic                                                 b_wb_write;
  sme_wb_idx_t                                          b_wb_write_idx;
  logic                                                 b_busy;


  // DRAM port
  logic                                                 ar_taken;
  sme_mshr_idx_t                                        ar_idx;
  logic                                                 r_valid;
  sme_mshr_idx_t                                        r_mshr;
  sme_data_t                                            r_data;
  logic                                                 r_bad;
  logic                                                 r_error;
  logic                                                 send_take;
  logic                                                 b_valid;
  sme_wb_idx_t                                          b_wb;
  logic                                                 b_error;
  logic                                                 w_error_valid;
  sme_wb_idx_t                                          w_error_pick;
  logic                                                 dram_busy;

  // Something was freed in the last two clocks
  logic                                                 freed;
  logic                                                 progress;
  logic                                                 progress_last;
  logic                                                 progress_recent;

  // ---------------------------------------------------------------------------------
  // Parts

  sme_mcache_bankc #(
      .META_KB(META_KB),
      .ENTRY_W(ENTRY_W)
  ) u_bankc (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (inval_clear),
      .enable           (enable),
      .enable_trk       (enable_trk),
      .geom             (geom),
      .progress         (progress_recent),
      .pf_allow         (pf_allow),
      .req_valid        (meta.ctr_req_valid),
      .req_ready        (meta.ctr_req_ready),
      .req_inc          (meta.ctr_req_inc),
      .req_roll         (meta.ctr_req_roll),
      .req_line         (meta.ctr_req_line),
      .req_keyid        (meta.ctr_req_keyid),
      .req_entry        (meta.ctr_req_entry),
      .rsp_valid        (meta.ctr_rsp_valid),
      .rsp_entry        (meta.ctr_rsp_entry),
      .rsp_major        (meta.ctr_rsp_major),
      .rsp_minor        (meta.ctr_rsp_minor),
      .rsp_overflow     (meta.ctr_rsp_overflow),
      .rsp_fail         (meta.ctr_rsp_fail),
      .rsp_line         (meta.ctr_rsp_line),
      .rsp_again        (meta.ctr_rsp_again),
      .ans_valid        (meta.ctr_ans_valid),
      .ans_entry        (meta.ctr_ans_entry),
      .ans_major        (meta.ctr_ans_major),
      .ans_minor        (meta.ctr_ans_minor),
      .ans_overflow     (meta.ctr_ans_overflow),
      .ans_fail         (meta.ctr_ans_fail),
      .ans_line         (meta.ctr_ans_line),
      .ans_again        (meta.ctr_ans_again),
      .install_valid    (walk.install_valid),
      .install_ready    (walk.install_ready),
      .install_mshr     (walk.install_mshr),
      .install_ack      (walk.install_ack),
      .install_nack     (walk.install_nack),
      .bump_valid       (walk.bump_valid),
      .bump_ready       (walk.bump_ready),
      .bump_walk        (walk.bump_walk),
      .bump_level       (walk.bump_level),
      .bump_page        (walk.bump_page),
      .bump_rsp_valid   (walk.bump_rsp_valid),
      .bump_rsp_walk    (walk.bump_rsp_walk),
      .bump_rsp_page    (walk.bump_rsp_page),
      .bump_rsp_holder  (walk.bump_rsp_holder),
      .bump_rsp_status  (walk.bump_rsp_status),
      .bump_rsp_anchor  (walk.bump_rsp_anchor),
      .bump_rsp_version (walk.bump_rsp_version),
      .start_valid      (walk.start_valid),
      .start_walk       (walk.start_walk),
      .start_page       (walk.start_page),
      .start_levels     (walk.start_levels),
      .start_mshr       (walk.start_mshr),
      .start_anchor     (walk.start_anchor),
      .start_anchor_mshr(walk.start_anchor_mshr),
      .start_version    (walk.start_version),
      .walk_done        (walk.walk_done),
      .walk_busy        (walk_busy),
      .look_line        (c_look),
      .mshr_hit         (mc_hit),
      .mshr_hit_idx     (mc_idx),
      .wb_hit           (wc_hit),
      .wb_hit_idx       (wc_idx),
      .evb_hit          (wc_evb),
      .evb_hit_walk     (wc_evb_walk),
      .mshr_pick_valid  (mc_pick_valid),
      .mshr_pick        (mc_pick),
      .mshr_pick_fresh  (mc_pick_fresh),
      .mshr_avail       (mc_avail),
      .mshr_state       (m_state),
      .mshr_mac         (m_mac),
      .mshr_line        (m_line),
      .mshr_level       (m_level),
      .mshr_data        (m_data),
      .mshr_dirty       (m_dirty),
      .mshr_deps        (m_deps),
      .wb_room          (wc_room),
      .wb_new           (wc_new),
      .wb_state         (w_state),
      .wb_ok            (w_ok),
      .wb_hashed        (w_hashed),
      .mshr_bumped      (m_bumped),
      .wb_bumped        (w_bumped),
      .mshr_freed       (m_freed),
      .alloc            (c_alloc),
      .alloc_level      (c_alloc_level),
      .alloc_idx        (c_alloc_idx),
      .alloc_chain      (c_alloc_chain),
      .reserved         (c_reserved),
      .dep              (c_dep),
      .dep_idx          (c_dep_idx),
      .install          (c_install),
      .install_idx      (c_l_mshr),
      .mshr_bump        (c_mshr_bump),
      .mshr_bump_idx    (c_mshr_bump_idx),
      .wb_bump          (c_wb_bump),
      .wb_bump_idx      (c_wb_bump_idx),
      .bump_slot        (c_bump_slot),
      .evb_walk         (c_evb_walk),
      .evb_alloc        (c_evb_alloc),
      .evb_line         (c_evb_line),
      .evb_drop         (c_evb_drop),
      .wb_alloc         (c_wb_alloc),
      .wb_alloc_line    (c_wb_line),
      .wb_alloc_level   (c_wb_level),
      .wb_alloc_page    (c_wb_page),
      .wb_fill          (c_wb_fill),
      .wb_fill_idx      (c_wb_fill_idx),
      .wb_fill_data     (c_wb_fill_data),
      .mshr_write       (c_mshr_write),
      .mshr_write_idx   (c_mshr_write_idx),
      .mshr_write_slot  (c_mshr_write_slot),
      .mshr_write_minor (c_mshr_write_minor),
      .mshr_hold        (c_mshr_hold),
      .mshr_unused      (m_unused),
      .pf_issue         (c_pf_issue),
      .pf_drop          (c_pf_drop),
      .mshr_use         (c_mshr_use),
      .mshr_use_idx     (c_mshr_use_idx),
      .first_used       (c_first_used),
      .pin_enable       (pin_enable),
      .unpin_valid      (unpin_valid),
      .unpin_line       (unpin_line),
      .busy             (c_busy)
  );

  sme_mcache_bankm #(
      .META_KB(META_KB),
      .ENTRY_W(ENTRY_W)
  ) u_bankm (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (inval_clear),
      .enable         (enable),
      .enable_trk     (enable_trk),
      .geom           (geom),
      .release_any    (progress),
      .req_valid      (meta.mac_req_valid),
      .req_ready      (meta.mac_req_ready),
      .req_write      (meta.mac_req_write),
      .req_line       (meta.mac_req_line),
      .req_keyid      (meta.mac_req_keyid),
      .req_entry      (meta.mac_req_entry),
      .req_tag        (meta.mac_req_tag),
      .rsp_valid      (meta.mac_rsp_valid),
      .rsp_entry      (meta.mac_rsp_entry),
      .rsp_slot       (meta.mac_rsp_slot),
      .rsp_fail       (meta.mac_rsp_fail),
      .ans_valid      (meta.mac_ans_valid),
      .ans_entry      (meta.mac_ans_entry),
      .ans_slot       (meta.mac_ans_slot),
      .ans_fail       (meta.mac_ans_fail),
      .ans_again      (meta.mac_ans_again),
      .look_line      (b_look),
      .mshr_hit       (mm_hit),
      .mshr_hit_idx   (mm_idx),
      .wb_hit         (wm_hit),
      .wb_hit_idx     (wm_idx),
      .mshr_pick_valid(mm_pick_valid),
      .mshr_pick      (mm_pick),
      .mshr_room      (mm_room),
      .mshr_state     (m_state),
      .mshr_mac       (m_mac),
      .mshr_line      (m_line),
      .mshr_data      (m_data),
      .mshr_mask      (m_mask),
      .mshr_dirty     (m_dirty),
      .mshr_poison    (m_poison),
      .wb_state       (w_state),
      .wb_room        (wm_room),
      .wb_new         (wm_new),
      .wb_b           (b_valid),
      .wb_b_idx       (b_wb),
      .alloc          (b_alloc),
      .alloc_idx      (b_alloc_idx),
      .alloc_move     (b_alloc_move),
      .alloc_line     (b_alloc_line),
      .alloc_mask     (b_alloc_mask),
      .alloc_dirty    (b_alloc_dirty),
      .move           (b_move),
      .move_idx       (b_move_idx),
      .move_data      (b_move_data),
      .mshr_write     (b_mshr_write),
      .mshr_write_idx (b_mshr_write_idx),
      .write_slot     (b_write_slot),
      .write_value    (b_write_value),
      .release_mshr   (b_release),
      .release_idx    (b_release_idx),
      .wb_alloc       (b_wb_alloc),
      .wb_alloc_line  (b_wb_line),
      .wb_alloc_mask  (b_wb_mask),
      .wb_fill        (b_wb_fill),
      .wb_fill_idx    (b_wb_fill_idx),
      .wb_fill_data   (b_wb_fill_data),
      .wb_write       (b_wb_write),
      .wb_write_idx   (b_wb_write_idx),
      .busy           (b_busy)
  );


  sme_mcache_mshr u_mshr (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (inval_clear),
      .c_look_line     (c_look),
      .c_look_hit      (mc_hit),
      .c_look_idx      (mc_idx),
      .m_look_line     (b_look),
      .m_look_hit      (mm_hit),
      .m_look_idx      (mm_idx),
      .levels          (geom.levels),
      .c_pick_valid    (mc_pick_valid),
      .c_pick          (mc_pick),
      .c_pick_fresh    (mc_pick_fresh),
      .c_reserved      (c_reserved),
      .c_avail         (mc_avail),
      .m_pick_valid    (mm_pick_valid),
      .m_pick          (mm_pick),
      .m_room          (mm_room),
      .c_alloc         (c_alloc),
      .c_alloc_level   (c_alloc_level),
      .c_alloc_idx     (c_alloc_idx),
      .c_alloc_chain   (c_alloc_chain),
      .c_alloc_prefetch(c_pf_issue),
      .c_use           (c_mshr_use),
      .c_use_idx       (c_mshr_use_idx),
      .c_dep           (c_dep),
      .c_dep_idx       (c_dep_idx),
      .c_install       (c_install),
      .c_install_idx   (c_l_mshr),
      .c_bump          (c_mshr_bump),
      .c_bump_idx      (c_mshr_bump_idx),
      .c_bump_slot     (c_bump_slot),
      .c_bumped        (m_bumped),
      .c_write         (c_mshr_write),
      .c_write_idx     (c_mshr_write_idx),
      .c_write_slot    (c_mshr_write_slot),
      .c_write_minor   (c_mshr_write_minor),
      .c_hold          (c_mshr_hold),
      .m_alloc         (b_alloc),
      .m_alloc_idx     (b_alloc_idx),
      .m_alloc_move    (b_alloc_move),
      .m_alloc_line    (b_alloc_line),
      .m_alloc_mask    (b_alloc_mask),
      .m_alloc_dirty   (b_alloc_dirty),
      .m_move          (b_move),
      .m_move_idx      (b_move_idx),
      .m_move_data     (b_move_data),
      .m_write         (b_mshr_write),
      .m_write_idx     (b_mshr_write_idx),
      .m_write_slot    (b_write_slot),
      .m_write_value   (b_write_value),
      .m_release       (b_release),
      .m_release_idx   (b_release_idx),
      .ar_taken        (ar_taken),
      .ar_idx          (ar_idx),
      .r_valid         (r_valid),
      .r_idx           (r_mshr),
      .r_data          (r_data),
      .r_bad           (r_bad),
      .r_error         (r_error),
      .verify          (walk.mshr_verify),
      .fail            (walk.mshr_fail),
      .release_valid   (walk.release_valid),
      .release_idx     (walk.release_mshr),
      .state           (m_state),
      .line            (m_line),
      .mac             (m_mac),
      .level           (m_level),
      .data            (m_data),
      .mask            (m_mask),
      .dirty           (m_dirty),
      .unused          (m_unused),
      .poison          (m_poison),
      .read_error      (m_read_error),
      .deps            (m_deps),
      .free            (m_free),
      .failed          (m_failed),
      .all_free        (m_all_free),
      .freed           (m_freed)
  );

  sme_mcache_wb u_wb (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (inval_clear),
      .c_look_line    (c_look),
      .c_look_hit     (wc_hit),
      .c_look_idx     (wc_idx),
      .c_look_evb     (wc_evb),
      .c_look_evb_walk(wc_evb_walk),
      .m_look_line    (b_look),
      .m_look_hit     (wm_hit),
      .m_look_idx     (wm_idx),
      .c_room         (wc_room),
      .c_new          (wc_new),
      .m_room         (wm_room),
      .m_new          (wm_new),
      .c_alloc        (c_wb_alloc),
      .c_alloc_idx    (wc_new),
      .c_alloc_line   (c_wb_line),
      .c_alloc_level  (c_wb_level),
      .c_alloc_page   (c_wb_page),
      .c_fill         (c_wb_fill),
      .c_fill_idx     (c_wb_fill_idx),
      .c_fill_data    (c_wb_fill_data),
      .m_alloc        (b_wb_alloc),
      .m_alloc_idx    (wm_new),
      .m_alloc_line   (b_wb_line),
      .m_alloc_mask   (b_wb_mask),
      .m_fill         (b_wb_fill),
      .m_fill_idx     (b_wb_fill_idx),
      .m_fill_data    (b_wb_fill_data),
      .m_write        (b_wb_write),
      .m_write_idx    (b_wb_write_idx),
      .m_write_slot   (b_write_slot),
      .m_write_value  (b_write_value),
      .c_bump         (c_wb_bump),
      .c_bump_idx     (c_wb_bump_idx),
      .c_bump_slot    (c_bump_slot),
      .evb_walk       (c_evb_walk),
      .evb_alloc      (c_evb_alloc),
      .evb_line       (c_evb_line),
      .evb_drop       (c_evb_drop),
      .evb_release    (walk.evbuf_release),
      .evict_take     (walk.evict_valid && walk.evict_ready),
      .evict_idx      (walk.evict_wb),
      .hash_valid     (walk.wb_hash_valid),
      .hash_idx       (walk.wb_hash_idx),
      .tag_valid      (walk.wb_tag_valid),
      .tag_idx        (walk.wb_tag_idx),
      .tag            (walk.wb_tag),
      .stuck_valid    (walk.wb_stuck_valid),
      .stuck_idx      (walk.wb_stuck_idx),
      .send_take      (send_take),
      .send_idx       (w_send_pick),
      .b_valid        (b_valid),
      .b_idx          (b_wb),
      .b_error        (b_error),
      .error_valid    (w_error_valid),
      .error_pick     (w_error_pick),
      .error_take     (w_error_valid && walk.wrerr_ready),
      .state          (w_state),
      .line           (w_line),
      .level          (w_level),
      .page           (w_page),
      .data           (w_data),
      .mask           (w_mask),
      .ok             (w_ok),
      .hashed         (w_hashed),
      .evict_valid    (w_evict_valid),
      .evict_pick     (w_evict_pick),
      .send_valid     (w_send_valid),
      .send_pick      (w_send_pick),
      .any_sent       (w_any_sent),
      .c_bumped       (w_bumped)
  );

  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      m_alloc_state[x] = (m_state[x] == SME_MSHR_ALLOC);
    end
  end

  sme_mcache_dram u_dram (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (inval_clear),
      .dram      (dram),
      .mshr_alloc(m_alloc_state),
      .mshr_line (m_line),
      .ar_taken  (ar_taken),
      .ar_idx    (ar_idx),
      .r_valid   (r_valid),
      .r_idx     (r_mshr),
      .r_data    (r_data),
      .r_bad     (r_bad),
      .r_error   (r_error),
      .send_valid(w_send_valid),
      .send_pick (w_send_pick),
      .wb_line   (w_line),
      .wb_data   (w_data),
      .wb_mask   (w_mask),
      .send_take (send_take),
      .b_valid   (b_valid),
      .b_idx     (b_wb),
      .b_error   (b_error),
      .busy      (dram_busy)
  );

  // ---------------------------------------------------------------------------------
  // Walker side

  for (genvar x = 0; x < SME_MSHRS; x++) begin : g_status
    assign walk.mshr_arrived[x]  = (m_state[x] == SME_MSHR_ARRIVED) ||
        (m_state[x] == SME_MSHR_VERIFIED) || (m_state[x] == SME_MSHR_FAILED);
    assign walk.mshr_poison[x] = m_poison[x];
    assign walk.mshr_read_error[x] = m_read_error[x];
    assign walk.mshr_verified[x] = (m_state[x] == SME_MSHR_VERIFIED);
    assign walk.mshr_failed[x] = m_failed[x];
  end

  // Line reads, AND-OR of one-hot selects
  always_comb begin
    walk.rd0_data = '0;
    walk.rd1_data = '0;
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      walk.rd0_data = walk.rd0_data | (m_data[x] & {SME_DATA_W{walk.rd0_idx == SME_MSHR_W'(x)}});
      walk.rd1_data = walk.rd1_data | (m_data[x] & {SME_DATA_W{walk.rd1_idx == SME_MSHR_W'(x)}});
    end
    walk.wb_rd_data = '0;
    for (int unsigned e = 0; e < SME_WB; e++) begin
      walk.wb_rd_data = walk.wb_rd_data |
          (w_data[e] & {SME_DATA_W{walk.wb_rd_idx == sme_wb_idx_t'(e)}});
    end
  end

  // Failed MAC fill to the log
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk.log_valid <= 1'b0;
    end else begin
      walk.log_valid <= r_valid && m_mac[r_mshr] && r_bad;
    end
    walk.log_line <= m_line[r_mshr];
    walk.log_read_error <= r_error;
  end

  assign walk.wrerr_valid = w_error_valid;
  assign walk.wrerr_line = w_line[w_error_pick];
  assign walk.wb_b_valid = b_valid && (b_wb < sme_wb_idx_t'(SME_WB_BANK));
  assign walk.wb_b_idx = b_wb;

  assign walk.evict_valid = w_evict_valid && !inval.req;
  assign walk.evict_wb = w_evict_pick;
  assign walk.evict_level = w_level[w_evict_pick];
  assign walk.evict_page = w_page[w_evict_pick];

  // ---------------------------------------------------------------------------------
  // Progress and invalidation

  assign freed = m_freed || (walk.walk_done != '0) || b_valid || (walk.evbuf_release != '0) ||
      (c_evb_drop != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || inval_clear) begin
      progress <= 1'b0;
      progress_last <= 1'b0;
    end else begin
      progress <= freed;
      progress_last <= progress;
    end
  end
  assign progress_recent = progress || progress_last;

  // A victim that has just reached its entry can take a bump, so its fill wakes too
  assign walk.wake = progress || c_wb_fill;

  // Prefetch is allowed only in a built region with some key ID in integrity mode, and
  // never in lockdown or once a build or an internal-key commit is pending. The gate is
  // taken from the other units' flops in the clock of the decision, so that no prefetch
  // starts in the clock in which a build or commit becomes pending.
  assign pf_allow = cfg.cfg.built && !cfg.cfg.building && !cfg.cfg.lockdown &&
      cfg.cfg.meta_reads && !inval.req && !keyctl.internal_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      keyctl.meta_busy <= 1'b0;
    end else begin
      keyctl.meta_busy <= (walk_busy != '0) || walk.busy || !m_all_free;
    end
  end

  // Failing prefetches that nobody met are dropped without a log entry, unless another
  // walk is anchored on one of their lines
  always_comb begin
    for (int unsigned x = 0; x < SME_MSHRS; x++) begin
      walk.mshr_unused[x] = m_unused[x];
      walk.mshr_held[x]   = m_deps[x] != '0;
    end
  end

  logic drained;
  logic inval_sent;
  assign drained = (walk_busy == '0) && !walk.busy && !dram_busy && !c_busy && !b_busy &&
      m_all_free && !w_any_sent;
  assign inval_clear = inval.req && drained && !inval_sent;
  assign walk.clear_top = inval_clear;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inval_sent <= 1'b0;
      inval.done <= 1'b0;
    end else begin
      inval.done <= inval_clear;
      if (inval_clear) inval_sent <= 1'b1;
      else if (!inval.req) inval_sent <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------
  // Statistics

  // A tracker request hits when its first lookup answers it with the line. That answer
  // leaves bank C six clocks and bank M five clocks after the request is taken, so each
  // request's entry is delayed by as much and compared with the response of that clock.
  // The top entry bit marks the rekey unit's requests (sme_mcache_port), which are not
  // counted. A request that was handed back is counted once, at its first lookup, so its
  // entry is marked at the hand-back and the request that comes again is skipped.
  localparam int unsigned CTR_FIRST_RSP = 6;
  localparam int unsigned MAC_FIRST_RSP = 5;

  localparam int unsigned CLIENT_ENTRIES = 1 << (ENTRY_W - 1);

  logic [CLIENT_ENTRIES-1:0] ctr_handed;
  logic [CLIENT_ENTRIES-1:0] mac_handed;
  logic [       ENTRY_W-2:0] ctr_req_client;
  logic [       ENTRY_W-2:0] mac_req_client;
  logic                      ctr_req_counted;
  logic                      mac_req_counted;
  assign ctr_req_client = meta.ctr_req_entry[ENTRY_W-2:0];
  assign mac_req_client = meta.mac_req_entry[ENTRY_W-2:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_handed <= '0;
      mac_handed <= '0;
    end else begin
      if (meta.ctr_req_valid && meta.ctr_req_ready && !meta.ctr_req_entry[ENTRY_W-1]) begin
        ctr_handed[ctr_req_client] <= 1'b0;
      end
      if (meta.mac_req_valid && meta.mac_req_ready && !meta.mac_req_entry[ENTRY_W-1]) begin
        mac_handed[mac_req_client] <= 1'b0;
      end
      if (meta.ctr_rsp_valid && meta.ctr_rsp_again && !meta.ctr_rsp_entry[ENTRY_W-1]) begin
        ctr_handed[meta.ctr_rsp_entry[ENTRY_W-2:0]] <= 1'b1;
      end
      if (meta.ctr_ans_valid && meta.ctr_ans_again && !meta.ctr_ans_entry[ENTRY_W-1]) begin
        ctr_handed[meta.ctr_ans_entry[ENTRY_W-2:0]] <= 1'b1;
      end
      if (meta.mac_rsp_valid && meta.mac_rsp_again && !meta.mac_rsp_entry[ENTRY_W-1]) begin
        mac_handed[meta.mac_rsp_entry[ENTRY_W-2:0]] <= 1'b1;
      end
      if (meta.mac_ans_valid && meta.mac_ans_again && !meta.mac_ans_entry[ENTRY_W-1]) begin
        mac_handed[meta.mac_ans_entry[ENTRY_W-2:0]] <= 1'b1;
      end
    end
  end

  assign ctr_req_counted = meta.ctr_req_valid && meta.ctr_req_ready &&
      !meta.ctr_req_entry[ENTRY_W-1] && !ctr_handed[ctr_req_client];
  assign mac_req_counted = meta.mac_req_valid && meta.mac_req_ready && !meta.mac_req_write &&
      !meta.mac_req_entry[ENTRY_W-1] && !mac_handed[mac_req_client];

  logic [CTR_FIRST_RSP-1:0] ctr_first_valid;
  logic [      ENTRY_W-1:0] ctr_first_entry [CTR_FIRST_RSP];
  logic                     ctr_first_hit;
  logic [MAC_FIRST_RSP-1:0] mac_first_valid;
  logic [      ENTRY_W-1:0] mac_first_entry [MAC_FIRST_RSP];
  logic                     mac_first_hit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_first_valid <= '0;
      mac_first_valid <= '0;
    end else begin
      ctr_first_valid <= {ctr_first_valid[CTR_FIRST_RSP-2:0], ctr_req_counted};
      mac_first_valid <= {mac_first_valid[MAC_FIRST_RSP-2:0], mac_req_counted};
    end
  end

  always_ff @(posedge clk) begin
    ctr_first_entry[0] <= meta.ctr_req_entry;
    mac_first_entry[0] <= meta.mac_req_entry;
    for (int unsigned k = 1; k < CTR_FIRST_RSP; k++) ctr_first_entry[k] <= ctr_first_entry[k-1];
    for (int unsigned k = 1; k < MAC_FIRST_RSP; k++) mac_first_entry[k] <= mac_first_entry[k-1];
  end

  assign ctr_first_hit = meta.ctr_rsp_valid && !meta.ctr_rsp_fail && !meta.ctr_rsp_again
      && (meta.ctr_rsp_entry == ctr_first_entry[CTR_FIRST_RSP-1]);
  assign mac_first_hit = meta.mac_rsp_valid && !meta.mac_rsp_fail
      && (meta.mac_rsp_entry == mac_first_entry[MAC_FIRST_RSP-1]);

  assign stat.ctr_hit = ctr_first_valid[CTR_FIRST_RSP-1] && ctr_first_hit;
  assign stat.ctr_miss = ctr_first_valid[CTR_FIRST_RSP-1] && !ctr_first_hit;
  assign stat.mac_hit = mac_first_valid[MAC_FIRST_RSP-1] && mac_first_hit;
  assign stat.mac_miss = mac_first_valid[MAC_FIRST_RSP-1] && !mac_first_hit;
  assign stat.walk_start = walk.start_valid;
  assign stat.writeback = send_take;
  assign stat.pf_issued = c_pf_issue;
  assign stat.pf_dropped = c_pf_drop;
  assign stat.pf_used = c_first_used;

  // Bank M forwards every stale hit, so it never hands a request back from its pipeline
  assign meta.mac_rsp_again = 1'b0;

endmodule
