// Bank C of the metadata cache: counter lines and tree nodes. Every pass looks up one
// line: P picks it, T reads its set, C compares the tags and the MSHRs and buffers, D
// decides, and R, M and W read, modify and write the data. A counter-line miss takes
// an MSHR and a walk slot at once, then searches the ancestors one level per pass
// from a search table, and an eviction walk's parent bump climbs the same way.
module sme_mcache_bankc
  import sme_pkg::*;
  import sme_meta_pkg::*;
  import sme_mcache_bankc_pkg::*;
#(
    parameter  int unsigned META_KB = SME_META_KB_MAX,
    parameter  int unsigned ENTRY_W = 7,
    localparam int unsigned SETS    = META_KB,
    localparam int unsigned SET_W   = $clog2(SETS),
    localparam int unsigned WAYS    = SME_META_WAYS,
    localparam int unsigned WAY_W   = $clog2(WAYS),
    localparam int unsigned TAGF_W  = SME_LINE_W - SET_W,
    localparam int unsigned CNT_W   = $clog2(SME_MSHRS + 1)
) (
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input logic      enable,
    input logic      enable_trk,
    input sme_geom_t geom,
    input logic      progress,
    input logic      pf_allow,

    // Tracker counter requests and responses
    input  logic                         req_valid,
    output logic                         req_ready,
    input  logic                         req_inc,
    input  logic                         req_roll,
    input  sme_line_t                    req_line,
    input  sme_keyid_t                   req_keyid,
    input  logic       [    ENTRY_W-1:0] req_entry,
    output logic                         rsp_valid,
    output logic       [    ENTRY_W-1:0] rsp_entry,
    output logic       [SME_MAJOR_W-1:0] rsp_major,
    output logic       [SME_MINOR_W-1:0] rsp_minor,
    output logic                         rsp_overflow,
    output logic                         rsp_fail,
    output sme_data_t                    rsp_line,
    output logic                         rsp_again,

    // Answers from the wait lists
    output logic                        ans_valid,
    output logic      [    ENTRY_W-1:0] ans_entry,
    output logic      [SME_MAJOR_W-1:0] ans_major,
    output logic      [SME_MINOR_W-1:0] ans_minor,
    output logic                        ans_overflow,
    output logic                        ans_fail,
    output sme_data_t                   ans_line,
    output logic                        ans_again,

    // Walker
    input  logic                                            install_valid,
    output logic                                            install_ready,
    input  sme_mshr_idx_t                                   install_mshr,
    output logic                                            install_ack,
    output logic                                            install_nack,
    input  logic                                            bump_valid,
    output logic                                            bump_ready,
    input  sme_evict_idx_t                                  bump_walk,
    input  sme_level_t                                      bump_level,
    input  sme_page_t                                       bump_page,
    output logic                                            bump_rsp_valid,
    output sme_evict_idx_t                                  bump_rsp_walk,
    output sme_page_t                                       bump_rsp_page,
    output sme_bump_e                                       bump_rsp_status,
    output sme_level_t                                      bump_rsp_anchor,
    output sme_version_t                                    bump_rsp_version,
    output sme_evict_idx_t                                  bump_rsp_holder,
    output logic                                            start_valid,
    output logic           [SME_WALK_W-1:0]                 start_walk,
    output sme_page_t                                       start_page,
    output sme_level_t                                      start_levels,
    output logic           [ SME_CHAIN-1:0][SME_MSHR_W-1:0] start_mshr,
    output sme_anchor_e                                     start_anchor,
    output sme_mshr_idx_t                                   start_anchor_mshr,
    output sme_version_t                                    start_version,
    input  logic           [ SME_WALKS-1:0]                 walk_done,
    output logic           [ SME_WALKS-1:0]                 walk_busy,

    // Lookup of one line in the MSHR file and the write-back buffer
    output sme_line_t                                        look_line,
    input  logic                                             mshr_hit,
    input  sme_mshr_idx_t                                    mshr_hit_idx,
    input  logic                                             wb_hit,
    input  sme_wb_idx_t                                      wb_hit_idx,
    input  logic                                             evb_hit,
    input  sme_evict_idx_t                                   evb_hit_walk,
    input  logic            [ SME_CHAIN-1:0]                 mshr_pick_valid,
    input  logic            [ SME_CHAIN-1:0][SME_MSHR_W-1:0] mshr_pick,
    input  logic                                             mshr_pick_fresh,
    input  logic            [     CNT_W-1:0]                 mshr_avail,
    input  sme_mshr_state_e                                  mshr_state     [SME_MSHRS],
    input  logic            [ SME_MSHRS-1:0]                 mshr_mac,
    input  sme_line_t                                        mshr_line      [SME_MSHRS],
    input  sme_level_t                                       mshr_level     [SME_MSHRS],
    input  sme_data_t                                        mshr_data      [SME_MSHRS],
    input  logic            [ SME_MSHRS-1:0]                 mshr_dirty,
    input  logic            [SME_DEPS_W-1:0]                 mshr_deps      [SME_MSHRS],
    input  logic                                             wb_room,
    input  sme_wb_idx_t                                      wb_new,
    input  sme_wb_state_e                                    wb_state       [   SME_WB],
    input  logic            [    SME_WB-1:0]                 wb_ok,
    input  logic            [    SME_WB-1:0]                 wb_hashed,
    input  sme_version_t                                     mshr_bumped,
    input  sme_version_t                                     wb_bumped,
    input  logic                                             mshr_freed,

    // MSHR and write-back updates
    output logic                                                     alloc,
    output logic           [          SME_CHAIN-1:0]                 alloc_level,
    output logic           [          SME_CHAIN-1:0][SME_MSHR_W-1:0] alloc_idx,
    output sme_line_t                                                alloc_chain     [SME_CHAIN],
    output logic           [              CNT_W-1:0]                 reserved,
    output logic                                                     dep,
    output sme_mshr_idx_t                                            dep_idx,
    output logic                                                     install,
    output sme_mshr_idx_t                                            install_idx,
    output logic                                                     mshr_bump,
    output sme_mshr_idx_t                                            mshr_bump_idx,
    output logic                                                     wb_bump,
    output sme_wb_idx_t                                              wb_bump_idx,
    output logic           [                    2:0]                 bump_slot,
    output sme_evict_idx_t                                           evb_walk,
    output logic           [          SME_CHAIN-1:0]                 evb_alloc,
    output sme_line_t                                                evb_line,
    output logic           [          SME_CHAIN-1:0]                 evb_drop,
    output logic                                                     wb_alloc,
    output sme_line_t                                                wb_alloc_line,
    output sme_level_t                                               wb_alloc_level,
    output sme_page_t                                                wb_alloc_page,
    output logic                                                     wb_fill,
    output sme_wb_idx_t                                              wb_fill_idx,
    output sme_data_t                                                wb_fill_data,
    output logic                                                     mshr_write,
    output sme_mshr_idx_t                                            mshr_write_idx,
    output logic           [SME_PAGE_LINES_LOG2-1:0]                 mshr_write_slot,
    output logic           [        SME_MINOR_W-1:0]                 mshr_write_minor,
    output logic           [          SME_MSHRS-1:0]                 mshr_hold,

    // Prefetches and first uses
    input  logic          [SME_MSHRS-1:0] mshr_unused,
    output logic                          pf_issue,
    output logic                          pf_drop,
    output logic                          mshr_use,
    output sme_mshr_idx_t                 mshr_use_idx,
    output logic                          first_used,

    // Pins of counter lines waiting for re-encryption
    input logic      pin_enable,
    input logic      unpin_valid,
    input sme_line_t unpin_line,

    output logic busy
);

  localparam int unsigned DEPTH = SETS * WAYS;
  localparam int unsigned ADDR_W = $clog2(DEPTH);

  typedef logic [SET_W-1:0] set_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [TAGF_W-1:0] tagf_t;
  typedef logic [ADDR_W-1:0] addr_t;

  typedef struct packed {
    logic               write;
    sme_line_t          line;
    sme_keyid_t         keyid;
    logic [ENTRY_W-1:0] entry;
    sme_tag_t           tag;
  } req_t;

  typedef logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] chain_mshr_t;

  // One set of tags as read in T and carried to D
  typedef struct packed {
    logic [WAYS-1:0]             valid;
    logic [WAYS-1:0]             dirty;
    logic [WAYS-1:0]             pin;
    logic [WAYS-1:0]             unused;
    logic [WAYS-1:0][2:0]        level;
    logic [WAYS-1:0][TAGF_W-1:0] tag;
    way_t                        rr;
  } ways_t;

  typedef struct packed {
    sme_cop_e              op;
    req_t                  req;
    set_t                  set;
    way_t                  way;
    logic [2:0]            slot;
    logic                  victim;
    logic                  was_dirty;
    sme_wb_idx_t           wb;
    logic [SME_WALK_W-1:0] walk_slot;
    sme_page_t             page;
    sme_level_t            levels;
    chain_mshr_t           mshr;
    sme_anchor_e           anchor;
    sme_mshr_idx_t         anchor_mshr;
    sme_bump_e             bump;
    sme_evict_idx_t        evict;
    sme_evict_idx_t        holder;
    sme_csrc_e             src;
    sme_version_t          version;
  } stage_t;

  // Tag writes of D and M
  logic                            ins_we;
  set_t                            ins_set;
  way_t                            ins_way;
  logic                            ins_dirty_new;
  logic                            ins_pin_new;
  logic                            ins_unused_new;
  logic                            use_we;
  set_t                            use_set;
  way_t                            use_way;
  tagf_t                           ins_tag;
  sme_level_t                      ins_level;
  logic                            set_dirty;
  set_t                            dirty_set;
  way_t                            dirty_way;
  logic                            undirty;
  logic                            pin_we;
  set_t                            m_set;
  way_t                            m_way;
  logic                            unpin_we;
  set_t                            unpin_set;
  way_t                            unpin_way;
  logic                            last_ins;
  way_t                            last_way;

  // Search table and the bump in flight
  logic                            search_valid;
  logic           [SME_WALK_W-1:0] search_pick;
  sme_page_t                       search_page;
  sme_level_t                      search_level;
  logic                            sel_search;
  logic                            sel_bump;
  logic                            sel_bs;
  logic                            bs_probe;
  logic                            bs_busy;
  sme_page_t                       bs_page;
  sme_level_t                      bs_level;
  logic           [ SME_CHAIN-1:0] bs_claim;
  sme_evict_idx_t                  bs_walk;
  logic                            walk_free;
  logic                            event_valid;
  logic                            d_clean;
  sme_mshr_idx_t                   d_walk_mshr;
  logic                            first_miss;
  sme_level_t                      anchor_level;
  logic                            ws_start;
  logic                            ws_next;
  logic                            ws_wait;
  logic                            ws_retry;
  logic                            ws_restart;
  logic                            bs_next;
  logic                            bs_again;
  logic                            bs_done;

  // Prefetch
  logic                            pf_valid;
  logic                            pf_urgent;
  sme_page_t                       pf_page;
  logic                            sel_pf;
  logic                            pass_taken;
  logic                            pf_room;
  logic                            look_valid;
  logic                            look_first;

  // ---------------------------------------------------------------------------------
  // P, T and C with the tag arrays

  logic                            t_valid;
  sme_cin_e                        t_in;
  sme_line_t                       t_line;
  logic                            c_valid;
  sme_cin_e                        c_in;
  sme_line_t                       c_line;
  logic                            d_valid;
  sme_cin_e                        d_in;
  req_t                            d_req;
  sme_page_t                       d_page;
  sme_level_t                      d_level;
  sme_line_t                       d_line;
  logic           [SME_WALK_W-1:0] d_walk;
  sme_mshr_idx_t                   d_mshr;
  ways_t                           d_ways;
  logic                            d_way_hit;
  way_t                            d_way;
  sme_line_t                       d_chain        [SME_CHAIN];
  logic                            lookup_busy;

  sme_mcache_bankc_lookup #(
      .req_t  (req_t),
      .ways_t (ways_t),
      .ENTRY_W(ENTRY_W),
      .SETS   (SETS)
  ) u_lookup (
      .clk           (clk),
      .rst_n         (rst_n),
      .clear         (clear),
      .enable        (enable),
      .enable_trk    (enable_trk),
      .geom          (geom),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_inc       (req_inc),
      .req_roll      (req_roll),
      .req_line      (req_line),
      .req_keyid     (req_keyid),
      .req_entry     (req_entry),
      .install_valid (install_valid),
      .install_ready (install_ready),
      .install_mshr  (install_mshr),
      .bump_valid    (bump_valid),
      .bump_ready    (bump_ready),
      .bump_level    (bump_level),
      .bump_page     (bump_page),
      .mshr_line     (mshr_line),
      .mshr_level    (mshr_level),
      .unpin_valid   (unpin_valid),
      .unpin_line    (unpin_line),
      .search_valid  (search_valid),
      .search_pick   (search_pick),
      .search_page   (search_page),
      .search_level  (search_level),
      .bs_probe      (bs_probe),
      .bs_busy       (bs_busy),
      .bs_page       (bs_page),
      .bs_level      (bs_level),
      .pf_valid      (pf_valid),
      .pf_urgent     (pf_urgent),
      .pf_page       (pf_page),
      .sel_search    (sel_search),
      .sel_bump      (sel_bump),
      .sel_bs        (sel_bs),
      .sel_pf        (sel_pf),
      .pass_taken    (pass_taken),
      .t_valid       (t_valid),
      .t_in          (t_in),
      .t_line        (t_line),
      .c_valid       (c_valid),
      .c_in          (c_in),
      .c_line        (c_line),
      .d_valid       (d_valid),
      .d_in          (d_in),
      .d_req         (d_req),
      .d_page        (d_page),
      .d_level       (d_level),
      .d_line        (d_line),
      .d_walk        (d_walk),
      .d_mshr        (d_mshr),
      .d_ways        (d_ways),
      .d_way_hit     (d_way_hit),
      .d_way         (d_way),
      .d_chain       (d_chain),
      .ins_we        (ins_we),
      .ins_set       (ins_set),
      .ins_way       (ins_way),
      .ins_dirty_new (ins_dirty_new),
      .ins_pin_new   (ins_pin_new),
      .ins_unused_new(ins_unused_new),
      .ins_tag       (ins_tag),
      .ins_level     (ins_level),
      .set_dirty     (set_dirty),
      .dirty_set     (dirty_set),
      .dirty_way     (dirty_way),
      .undirty       (undirty),
      .pin_we        (pin_we),
      .m_set         (m_set),
      .m_way         (m_way),
      .unpin_we      (unpin_we),
      .unpin_set     (unpin_set),
      .unpin_way     (unpin_way),
      .use_we        (use_we),
      .use_set       (use_set),
      .use_way       (use_way),
      .last_ins      (last_ins),
      .last_way      (last_way),
      .busy          (lookup_busy)
  );

  assign look_line = c_line;

  // ---------------------------------------------------------------------------------
  // D: decide

  localparam int unsigned LISTS = SME_MSHRS + SME_WB + 1;
  localparam int unsigned LIST_W = $clog2(LISTS);

  logic                           d_stale;
  logic                           wait_append;
  logic   [           LIST_W-1:0] wait_list;
  logic   [SME_PAGE_LINES_LOG2:0] wait_info;
  logic   [        SME_MSHRS-1:0] pin_at_install;
  logic                           unpin_mshr;
  stage_t                         d_out;
  logic                           rd_en;
  addr_t                          rd_addr;

  sme_mcache_bankc_decide #(
      .req_t  (req_t),
      .ways_t (ways_t),
      .stage_t(stage_t),
      .SETS   (SETS)
  ) u_decide (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .levels         (geom.levels),
      .level_base     (geom.level_base),
      .d_valid        (d_valid),
      .d_in           (d_in),
      .d_req          (d_req),
      .d_page         (d_page),
      .d_level        (d_level),
      .d_line         (d_line),
      .d_walk         (d_walk),
      .d_mshr         (d_mshr),
      .d_ways         (d_ways),
      .d_way_hit      (d_way_hit),
      .d_way          (d_way),
      .d_stale        (d_stale),
      .t_valid        (t_valid),
      .t_in           (t_in),
      .t_line         (t_line),
      .c_valid        (c_valid),
      .c_in           (c_in),
      .c_line         (c_line),
      .mshr_hit       (mshr_hit),
      .mshr_hit_idx   (mshr_hit_idx),
      .wb_hit         (wb_hit),
      .wb_hit_idx     (wb_hit_idx),
      .evb_hit        (evb_hit),
      .evb_hit_walk   (evb_hit_walk),
      .mshr_pick_valid(mshr_pick_valid),
      .mshr_pick      (mshr_pick),
      .mshr_pick_fresh(mshr_pick_fresh),
      .mshr_avail     (mshr_avail),
      .mshr_state     (mshr_state),
      .mshr_dirty     (mshr_dirty),
      .mshr_deps      (mshr_deps),
      .mshr_hold      (mshr_hold),
      .wb_room        (wb_room),
      .wb_new         (wb_new),
      .wb_state       (wb_state),
      .wb_ok          (wb_ok),
      .wb_hashed      (wb_hashed),
      .pin_at_install (pin_at_install),
      .mshr_unused    (mshr_unused),
      .pf_room        (pf_room),
      .walk_free      (walk_free),
      .d_clean        (d_clean),
      .d_walk_mshr    (d_walk_mshr),
      .event_valid    (event_valid),
      .bs_claim       (bs_claim),
      .bs_walk        (bs_walk),
      .first_miss     (first_miss),
      .anchor_level   (anchor_level),
      .ws_start       (ws_start),
      .ws_next        (ws_next),
      .ws_wait        (ws_wait),
      .ws_retry       (ws_retry),
      .ws_restart     (ws_restart),
      .bs_next        (bs_next),
      .bs_again       (bs_again),
      .bs_done        (bs_done),
      .last_ins       (last_ins),
      .last_way       (last_way),
      .ins_we         (ins_we),
      .ins_set        (ins_set),
      .ins_way        (ins_way),
      .ins_dirty_new  (ins_dirty_new),
      .ins_pin_new    (ins_pin_new),
      .ins_unused_new (ins_unused_new),
      .ins_tag        (ins_tag),
      .ins_level      (ins_level),
      .set_dirty      (set_dirty),
      .dirty_set      (dirty_set),
      .dirty_way      (dirty_way),
      .unpin_we       (unpin_we),
      .unpin_set      (unpin_set),
      .unpin_way      (unpin_way),
      .use_we         (use_we),
      .use_set        (use_set),
      .use_way        (use_way),
      .look_valid     (look_valid),
      .look_first     (look_first),
      .mshr_use       (mshr_use),
      .pf_issue       (pf_issue),
      .pf_drop        (pf_drop),
      .wait_append    (wait_append),
      .wait_list      (wait_list),
      .wait_info      (wait_info),
      .unpin_mshr     (unpin_mshr),
      .alloc          (alloc),
      .alloc_level    (alloc_level),
      .alloc_idx      (alloc_idx),
      .dep            (dep),
      .dep_idx        (dep_idx),
      .install_ack    (install_ack),
      .install_nack   (install_nack),
      .wb_alloc       (wb_alloc),
      .wb_alloc_line  (wb_alloc_line),
      .wb_alloc_level (wb_alloc_level),
      .wb_alloc_page  (wb_alloc_page),
      .mshr_bump      (mshr_bump),
      .mshr_bump_idx  (mshr_bump_idx),
      .wb_bump        (wb_bump),
      .wb_bump_idx    (wb_bump_idx),
      .bump_slot      (bump_slot),
      .evb_alloc      (evb_alloc),
      .evb_drop       (evb_drop),
      .d_out          (d_out),
      .rd_en          (rd_en),
      .rd_addr        (rd_addr)
  );

  assign install_idx = d_mshr;
  assign mshr_use_idx = mshr_hit_idx;
  assign first_used = mshr_use || use_we;
  assign install = ins_we;
  assign alloc_chain = d_chain;
  assign evb_line = d_line;
  assign evb_walk = bs_walk;

  // ---------------------------------------------------------------------------------
  // Data array, R, M and W

  logic data_busy;

  sme_mcache_bankc_data #(
      .stage_t(stage_t),
      .ENTRY_W(ENTRY_W),
      .SETS   (SETS)
  ) u_data (
      .clk              (clk),
      .rst_n            (rst_n),
      .clear            (clear),
      .d_out            (d_out),
      .rd_en            (rd_en),
      .rd_addr          (rd_addr),
      .d_mshr           (d_mshr),
      .mshr_data        (mshr_data),
      .mshr_bumped      (mshr_bumped),
      .wb_bumped        (wb_bumped),
      .pin_enable       (pin_enable),
      .undirty          (undirty),
      .pin_we           (pin_we),
      .m_set            (m_set),
      .m_way            (m_way),
      .rsp_valid        (rsp_valid),
      .rsp_entry        (rsp_entry),
      .rsp_major        (rsp_major),
      .rsp_minor        (rsp_minor),
      .rsp_overflow     (rsp_overflow),
      .rsp_fail         (rsp_fail),
      .rsp_line         (rsp_line),
      .rsp_again        (rsp_again),
      .start_valid      (start_valid),
      .start_walk       (start_walk),
      .start_page       (start_page),
      .start_levels     (start_levels),
      .start_mshr       (start_mshr),
      .start_anchor     (start_anchor),
      .start_anchor_mshr(start_anchor_mshr),
      .start_version    (start_version),
      .bump_rsp_valid   (bump_rsp_valid),
      .bump_rsp_walk    (bump_rsp_walk),
      .bump_rsp_page    (bump_rsp_page),
      .bump_rsp_status  (bump_rsp_status),
      .bump_rsp_anchor  (bump_rsp_anchor),
      .bump_rsp_version (bump_rsp_version),
      .bump_rsp_holder  (bump_rsp_holder),
      .wb_fill          (wb_fill),
      .wb_fill_idx      (wb_fill_idx),
      .wb_fill_data     (wb_fill_data),
      .busy             (data_busy)
  );

  // ---------------------------------------------------------------------------------
  // Wait lists and their answers

  logic ans_busy;

  sme_mcache_bankc_ans #(
      .ENTRY_W(ENTRY_W)
  ) u_ans (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .append          (wait_append),
      .append_list     (wait_list),
      .append_entry    (d_req.entry),
      .append_info     (wait_info),
      .look_valid      (d_valid && d_in == SME_CIN_TRK),
      .look_entry      (d_req.entry),
      .look_again      (d_out.op == SME_COP_AGAIN),
      .look_took       (first_miss),
      .mshr_state      (mshr_state),
      .mshr_mac        (mshr_mac),
      .mshr_data       (mshr_data),
      .wb_state        (wb_state),
      .mshr_freed      (mshr_freed),
      .walk_done       (walk_done),
      .pin_enable      (pin_enable),
      .unpin           (unpin_mshr),
      .unpin_idx       (mshr_hit_idx),
      .pin_at_install  (pin_at_install),
      .mshr_write      (mshr_write),
      .mshr_write_idx  (mshr_write_idx),
      .mshr_write_slot (mshr_write_slot),
      .mshr_write_minor(mshr_write_minor),
      .mshr_hold       (mshr_hold),
      .ans_valid       (ans_valid),
      .ans_entry       (ans_entry),
      .ans_major       (ans_major),
      .ans_minor       (ans_minor),
      .ans_overflow    (ans_overflow),
      .ans_fail        (ans_fail),
      .ans_line        (ans_line),
      .ans_again       (ans_again),
      .busy            (ans_busy)
  );

  // ---------------------------------------------------------------------------------
  // Search table and the bump in flight

  sme_mcache_bankc_search u_search (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .levels      (geom.levels),
      .progress    (progress),
      .search_valid(search_valid),
      .search_pick (search_pick),
      .search_page (search_page),
      .search_level(search_level),
      .sel_search  (sel_search),
      .sel_bump    (sel_bump),
      .sel_bs      (sel_bs),
      .bump_walk   (bump_walk),
      .bump_level  (bump_level),
      .bump_page   (bump_page),
      .d_walk      (d_walk),
      .d_page      (d_page),
      .d_level     (d_level),
      .d_clean     (d_clean),
      .d_walk_mshr (d_walk_mshr),
      .first_miss  (first_miss),
      .first_mshr  (mshr_pick[0]),
      .ws_start    (ws_start),
      .ws_next     (ws_next),
      .ws_wait     (ws_wait),
      .ws_retry    (ws_retry),
      .ws_restart  (ws_restart),
      .bs_next     (bs_next),
      .bs_again    (bs_again),
      .bs_done     (bs_done),
      .alloc       (alloc),
      .evb_alloc   (evb_alloc),
      .anchor_level(anchor_level),
      .walk_free   (walk_free),
      .walk_done   (walk_done),
      .walk_busy   (walk_busy),
      .reserved    (reserved),
      .event_valid (event_valid),
      .bs_probe    (bs_probe),
      .bs_busy     (bs_busy),
      .bs_page     (bs_page),
      .bs_level    (bs_level),
      .bs_claim    (bs_claim),
      .bs_walk     (bs_walk)
  );

  // ---------------------------------------------------------------------------------
  // Streams of pages

  sme_mcache_bankc_pf u_pf (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (clear),
      .allow     (pf_allow),
      .levels    (geom.levels),
      .last_page (SME_PAGE_W'(geom.index_mask >> SME_PAGE_LINES_LOG2)),
      .look_valid(look_valid),
      .look_page (d_page),
      .look_first(look_first),
      .pf_valid  (pf_valid),
      .pf_urgent (pf_urgent),
      .pf_page   (pf_page),
      .pf_taken  (sel_pf),
      .pass_taken(pass_taken),
      .alloc     (alloc),
      .mshr_avail(mshr_avail),
      .walk_busy (walk_busy),
      .pf_room   (pf_room)
  );

  assign busy = lookup_busy || data_busy || bs_busy || (walk_busy != '0) || ans_busy;

endmodule
