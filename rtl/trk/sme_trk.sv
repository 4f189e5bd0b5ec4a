// Line tracker. Every line request from the slave port takes an entry, waits behind
// older requests to its 64-byte line, goes to DRAM and, in XTS or GCM mode, through the
// cipher and the tag check, and answers in per-ID order. Writes leave their entry once DRAM has their
// data and stay in the posted-write table until the DRAM B. Each entry keeps the key
// ID and mode it was accepted with, and everything after acceptance uses those.
module sme_trk
  import sme_pkg::*;
  import sme_trk_pkg::*;
#(
    // Kept so that every unit takes the same parameters from the top level
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_KEYS = 128,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_PWT = SME_PWT_MAX,
    parameter int unsigned NUM_BQ = NUM_TRK,
    parameter int unsigned LQ_DEPTH = 32,
    parameter int unsigned WOQ_DEPTH = 32,
    // The cache answers MAC writes, and a write counts as taken at its answer
    parameter bit MAC_WRITE_ACK = 1'b0
) (
    input logic clk,
    input logic rst_n,

    sme_run_if.dst    run,
    sme_cfg_if.dst    cfg,
    sme_rd_req_if.dst rd_req,
    sme_wr_req_if.dst wr_req,
    sme_rsp_if.src    rsp,
    sme_keyctl_if.trk keyctl,
    sme_xts_if.trk    xts,
    sme_meta_if.trk   meta,
    sme_aes_if.client gcm_rd,
    sme_aes_if.client gcm_wr,
    sme_aes_if.client mask,
    sme_ghash_if.client ghash_rd,
    sme_ghash_if.client ghash_wr,
    sme_dram_if.client dram,
    sme_log_if.src    log,
    sme_rekey_if.trk  rekey
);

  localparam int unsigned IDX_W = $clog2(NUM_TRK);
  localparam int unsigned PWT_W = $clog2(NUM_PWT);
  localparam int unsigned BQ_W = $clog2(NUM_BQ);
  localparam int unsigned FREE_CNT_W = $clog2(NUM_TRK + 1);

  // Entry state
  sme_trk_st_e [NUM_TRK-1:0] e_state;
  sme_line_t [NUM_TRK-1:0] e_line;
  sme_keyid_t [NUM_TRK-1:0] e_keyid;
  sme_axi_id_t [NUM_TRK-1:0] e_axi_id;
  logic [NUM_TRK-1:0][BQ_W-1:0] e_bq;
  logic [NUM_TRK-1:0][IDX_W-1:0] e_lsucc;
  logic [NUM_TRK-1:0] e_valid;
  logic [NUM_TRK-1:0] e_wr;
  logic [NUM_TRK-1:0] e_xts;
  logic [NUM_TRK-1:0] e_gcm;
  logic [NUM_TRK-1:0] e_rmw;
  logic [NUM_TRK-1:0] e_last;
  logic [NUM_TRK-1:0] e_poison;
  logic [NUM_TRK-1:0] e_err;
  logic [NUM_TRK-1:0] e_reject;
  logic [NUM_TRK-1:0] e_has_tw;
  logic [NUM_TRK-1:0] e_tw_pend;
  logic [NUM_TRK-1:0] e_llive;
  logic [NUM_TRK-1:0] e_lsucc_valid;
  logic [NUM_TRK-1:0] e_isucc_valid;
  logic [NUM_TRK-1:0][IDX_W-1:0] e_isucc;
  logic [NUM_TRK-1:0] e_id_live;
  logic [NUM_TRK-1:0] rsp_ready;
  logic id_wake_valid;
  logic [IDX_W-1:0] id_wake_idx;
  logic [NUM_TRK-1:0] fin_e;
  logic fail_valid;
  logic [IDX_W-1:0] fail_idx;

  // Picker requests and picks
  logic [NUM_TRK-1:0] req_ar;
  logic [NUM_TRK-1:0] req_tw;
  logic [NUM_TRK-1:0] req_wsel_byp;
  logic [NUM_TRK-1:0] req_wsel_xts;
  logic [NUM_TRK-1:0] req_wsel_rmw;
  logic [NUM_TRK-1:0] req_wsel_fwd;
  logic [NUM_TRK-1:0] req_wsel_gcm;
  logic [NUM_TRK-1:0] req_redo;
  logic [NUM_TRK-1:0] req_rsp;
  logic [NUM_TRK-1:0] pick_ar;
  logic [NUM_TRK-1:0] pick_tw;
  logic [NUM_TRK-1:0] pick_wsel;
  logic [NUM_TRK-1:0] pick_redo;
  logic [NUM_TRK-1:0] pick_rsp;

  // Acceptance
  logic [FREE_CNT_W-1:0] free_count;
  logic [FREE_CNT_W-1:0] free_count_next;
  logic rd_ready_q;
  logic wr_ready_q;
  logic bq_space_next;
  logic [1:0][IDX_W-1:0] free_head;
  logic [3:0] free_push;
  logic [3:0][IDX_W-1:0] free_push_idx;
  logic rd_acc;
  logic wr_acc;
  logic wr_alloc;
  logic rd_reject;
  logic wr_skip;
  logic wr_rmw;
  logic [IDX_W-1:0] rd_idx;
  logic [IDX_W-1:0] wr_idx;
  logic [BQ_W-1:0] wr_bq;
  logic bq_dram_err_valid;
  logic [BQ_W-1:0] bq_dram_err_slot;
  logic bq_sent_valid;
  logic [BQ_W-1:0] bq_sent_slot;

  // Links
  logic link_rd_valid;
  logic [IDX_W-1:0] link_rd_idx;
  logic link_rd_wait;
  logic link_rd_head;
  logic [NUM_TRK-1:0] link_rd_lpred;
  logic [NUM_PWT-1:0] link_rd_ppred;
  logic [NUM_TRK-1:0] link_rd_ipred;
  logic link_wr_valid;
  logic [IDX_W-1:0] link_wr_idx;
  logic link_wr_wait;
  logic link_wr_head;
  logic [NUM_TRK-1:0] link_wr_lpred;
  logic [NUM_PWT-1:0] link_wr_ppred;
  logic [NUM_TRK-1:0] link_wr_ipred;

  // Posted writes
  logic pwt_slot_avail;
  logic [PWT_W-1:0] pwt_slot_idx;
  logic [NUM_PWT-1:0] p_valid;
  sme_line_t [NUM_PWT-1:0] p_line;
  logic [NUM_PWT-1:0] p_has_succ;
  logic [NUM_PWT-1:0] fin_p;
  logic pwt_wake_valid;
  logic [IDX_W-1:0] pwt_wake_idx;
  logic post_valid;
  logic [IDX_W-1:0] post_idx;
  logic post_succ_valid;
  logic [IDX_W-1:0] post_succ;
  logic post_q_valid;
  logic [IDX_W-1:0] post_q_idx;
  logic [PWT_W-1:0] post_q_slot;

  // Datapath events
  logic direct_valid;
  logic gdirect_valid;
  logic [IDX_W-1:0] direct_idx;
  logic rrb_valid;
  logic [IDX_W-1:0] rrb_idx;
  sme_rrb_kind_e rrb_kind;
  logic park_valid;
  logic [IDX_W-1:0] park_idx;
  logic rrb_rmw;
  logic rsp_done_valid;
  logic [IDX_W-1:0] rsp_done_idx;

  // Shared buffer ports
  logic ptb_rd_en_rd;
  logic [IDX_W-1:0] ptb_rd_addr_rd;
  logic ptb_rd_en_wr;
  logic [IDX_W-1:0] ptb_rd_addr_wr;
  sme_data_t ptb_rd_data;
  logic ptb_free_wr;
  logic rrb_free_wr;
  logic rmw_block;
  logic rrb_rd_en_wr;
  logic [IDX_W-1:0] rrb_rd_addr_wr;
  sme_data_t rrb_rd_data;

  // Issue registers
  logic ar_valid;
  logic [IDX_W-1:0] ar_idx;
  sme_line_t ar_line;
  logic ar_take;
  logic [2:0] rd_issue_push;
  logic [2:0][IDX_W-1:0] rd_issue_idx;
  logic [0:0][IDX_W-1:0] ar_head;
  logic [FREE_CNT_W-1:0] ar_count;
  logic ar_pop;
  logic [NUM_TRK-1:0] ar_pick_onehot;
  logic rmw_ar_any;
  logic rmw_turn_q;
  logic rmw_turn_now;
  logic ar_pick_valid;
  logic [IDX_W-1:0] ar_pick_idx;
  logic tw_valid;
  logic [IDX_W-1:0] tw_idx;
  sme_keyid_t tw_keyid;
  sme_line_t tw_line;
  logic tw_take;
  logic [1:0] tw_push;
  logic [1:0][IDX_W-1:0] tw_push_idx;
  logic [0:0][IDX_W-1:0] tw_head;
  logic [FREE_CNT_W-1:0] tw_count;
  logic tw_pick_valid;
  logic [IDX_W-1:0] tw_pick_idx;

  // Integrity
  logic [NUM_TRK-1:0] g_start;
  logic [NUM_TRK-1:0] g_start_inc;
  logic [NUM_TRK-1:0] g_start_keep;
  logic [NUM_TRK-1:0] g_again;
  logic [NUM_TRK-1:0] g_again_go;
  logic [NUM_TRK-1:0] g_ready;
  logic [NUM_TRK-1:0] g_pend;
  logic [NUM_TRK-1:0] g_zero;
  logic [NUM_TRK-1:0] g_mfail;
  logic [NUM_TRK-1:0] g_derr;
  logic [NUM_TRK-1:0] g_mac_done;
  logic derr_valid;
  logic [IDX_W-1:0] derr_idx;
  logic drop_valid;
  logic [IDX_W-1:0] drop_idx;
  logic drop_take;
  logic drop_hold;
  logic pad_want;
  logic pad_allow;
  logic tw_stuck_q;
  logic [1:0] tw_inflight_q;
  logic pad_turn_q;
  logic pad_rsp_valid;
  logic [IDX_W-1:0] pad_rsp_idx;
  sme_data_t pad_rsp_data;
  logic wtag_valid;
  logic [IDX_W-1:0] wtag_idx;
  logic [SME_TAG_W-1:0] wtag;
  logic buf_rd_en;
  logic [IDX_W-1:0] buf_rd_addr;
  logic [SME_TAG_W-1:0] mask_rd_data;
  logic [SME_MAC_SLOT_W-1:0] slot_rd_data;

  // Page hold
  logic [NUM_TRK-1:0] hold_go;
  logic [NUM_TRK-1:0] hold_block;
  logic [NUM_TRK-1:0] hold_held;
  logic [NUM_TRK-1:0] hold_retry;
  logic [NUM_TRK-1:0] hold_keep;
  logic [NUM_TRK-1:0] hold_ar;
  logic hold_busy;
  logic [1:0] ovf_valid;
  logic [1:0][IDX_W-1:0] ovf_idx;

  // Log
  logic log_rd_valid;
  logic [IDX_W-1:0] log_rd_idx;
  logic log_rd_poison;
  logic log_tag_valid;
  logic [IDX_W-1:0] log_tag_idx;
  logic log_wr_valid;
  logic [PWT_W-1:0] log_wr_slot;
  sme_keyid_t [NUM_PWT-1:0] p_keyid;
  logic [1:0] finish_free;
  logic rd_release_valid;
  logic [IDX_W-1:0] rd_release_idx;
  logic wr_release_valid;
  logic [PWT_W-1:0] wr_release_slot;
  logic log_valid;
  sme_trk_log_t log_entry;

  // Key drain
  logic [NUM_TRK-1:0] busy_vec;
  logic busy_q;
  logic acc_match;
  logic acc_match_q;
  logic hold_valid_q;
  sme_keyid_t hold_keyid_q;
  logic hold_new;
  logic hold_new_q;

  // Acceptance
  assign rd_reject = rd_req.req.reject || (rd_req.req.mode == SME_MODE_OFF);
  assign wr_skip = wr_req.req.reject || wr_req.req.drop || (wr_req.req.mode == SME_MODE_OFF);
  assign wr_rmw = ((wr_req.req.mode == SME_MODE_XTS) || (wr_req.req.mode == SME_MODE_GCM)) &&
      (wr_req.req.strb != '1);

  // Two free entries are kept back so that both ports can allocate without a priority.
  // The readies are flops, set from the free count that this clock's events leave.
  assign free_count_next = free_count + FREE_CNT_W'($countones(
      free_push
  )) - FREE_CNT_W'(rd_acc) - FREE_CNT_W'(wr_alloc);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ready_q <= 1'b0;
      wr_ready_q <= 1'b0;
    end else begin
      rd_ready_q <= run.run && (free_count_next >= FREE_CNT_W'(2));
      wr_ready_q <= run.run && (free_count_next >= FREE_CNT_W'(2)) && bq_space_next;
    end
  end

  assign rd_req.ready = rd_ready_q;
  assign wr_req.ready = wr_ready_q;

  assign rd_acc = rd_req.valid && rd_req.ready;
  assign wr_acc = wr_req.valid && wr_req.ready;
  assign wr_alloc = wr_acc && !wr_skip;
  assign rd_idx = free_head[0];
  assign wr_idx = rd_acc ? free_head[1] : free_head[0];

  // Failed lines whose log record waits are released later by the log
  assign free_push = {rd_release_valid, finish_free[1], post_valid, finish_free[0]};
  assign free_push_idx = {rd_release_idx, fail_idx, post_idx, rsp_done_idx};

  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (4),
      .POP       (2),
      .RESET_FULL(1'b1)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(free_push),
      .push_idx  (free_push_idx),
      .pop_count (2'(rd_acc) + 2'(wr_alloc)),
      .head      (free_head),
      .count     (free_count)
  );

  sme_trk_bq #(
      .NUM_TRK(NUM_TRK),
      .NUM_BQ (NUM_BQ)
  ) u_bq (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_valid     (wr_acc),
      .acc_first     (wr_req.req.first),
      .acc_last      (wr_req.req.last),
      .acc_axi_id    (wr_req.req.axi_id),
      .acc_err       (wr_skip),
      .acc_alloc     (wr_alloc),
      .acc_slot      (wr_bq),
      .acc_space_next(bq_space_next),
      .post_valid    (post_valid),
      .post_slot     (e_bq[post_idx]),
      .fail_valid    (fail_valid),
      .fail_slot     (e_bq[fail_idx]),
      .dram_err_valid(bq_dram_err_valid),
      .dram_err_slot (bq_dram_err_slot),
      .b_valid       (rsp.b_valid),
      .b_ready       (rsp.b_ready),
      .b_id          (rsp.b_id),
      .b_resp        (rsp.b_resp),
      .sent_valid    (bq_sent_valid),
      .sent_slot     (bq_sent_slot)
  );

  // Entries
  sme_trk_ent #(
      .NUM_TRK(NUM_TRK),
      .NUM_BQ (NUM_BQ)
  ) u_ent (
      .clk           (clk),
      .rst_n         (rst_n),
      .acc_rd_valid  (rd_acc),
      .acc_rd_idx    (rd_idx),
      .acc_rd_req    (rd_req.req),
      .acc_rd_reject (rd_reject),
      .acc_wr_valid  (wr_alloc),
      .acc_wr_idx    (wr_idx),
      .acc_wr_req    (wr_req.req),
      .acc_wr_rmw    (wr_rmw),
      .acc_wr_bq     (wr_bq),
      .link_rd_valid (link_rd_valid),
      .link_rd_idx   (link_rd_idx),
      .link_rd_wait  (link_rd_wait),
      .link_rd_head  (link_rd_head),
      .link_rd_lpred (link_rd_lpred),
      .link_rd_ipred (link_rd_ipred),
      .link_wr_valid (link_wr_valid),
      .link_wr_idx   (link_wr_idx),
      .link_wr_wait  (link_wr_wait),
      .link_wr_lpred (link_wr_lpred),
      .pwt_wake_valid(pwt_wake_valid),
      .pwt_wake_idx  (pwt_wake_idx),
      .pick_ar       (pick_ar),
      .pick_tw       (pick_tw),
      .pick_wsel     (pick_wsel),
      .pick_redo     (pick_redo),
      .pick_rsp      (pick_rsp),
      .direct_valid  (direct_valid || gdirect_valid),
      .direct_idx    (direct_idx),
      .rrb_valid     (rrb_valid),
      .rrb_idx       (rrb_idx),
      .rrb_kind      (rrb_kind),
      .rrb_rmw       (rrb_rmw),
      .park_valid    (park_valid),
      .park_idx      (park_idx),
      .tw_rsp_valid  (xts.tw_rsp_valid),
      .tw_rsp_idx    (IDX_W'(xts.tw_rsp_entry)),
      .wr_rsp_valid  (xts.wr_rsp_valid),
      .wr_rsp_idx    (IDX_W'(xts.wr_rsp_entry)),
      .post_valid    (post_valid),
      .post_idx      (post_idx),
      .rsp_done_valid(rsp_done_valid),
      .rsp_done_idx  (rsp_done_idx),
      .id_wake_valid (id_wake_valid),
      .id_wake_idx   (id_wake_idx),
      .g_ready       (g_ready),
      .g_pend        (g_pend),
      .g_start       (g_start),
      .g_start_inc   (g_start_inc),
      .g_start_keep  (g_start_keep),
      .g_again       (g_again),
      .g_again_go    (g_again_go),
      .hold_go       (hold_go),
      .hold_block    (hold_block),
      .hold_held     (hold_held),
      .hold_retry    (hold_retry),
      .hold_keep     (hold_keep),
      .hold_ar       (hold_ar),
      .e_state       (e_state),
      .e_line        (e_line),
      .e_keyid       (e_keyid),
      .e_axi_id      (e_axi_id),
      .e_bq          (e_bq),
      .e_valid       (e_valid),
      .e_wr          (e_wr),
      .e_xts         (e_xts),
      .e_gcm         (e_gcm),
      .e_rmw         (e_rmw),
      .e_last        (e_last),
      .e_poison      (e_poison),
      .e_err         (e_err),
      .e_reject      (e_reject),
      .e_has_tw      (e_has_tw),
      .e_tw_pend     (e_tw_pend),
      .e_llive       (e_llive),
      .e_lsucc_valid (e_lsucc_valid),
      .e_lsucc       (e_lsucc),
      .e_isucc_valid (e_isucc_valid),
      .e_isucc       (e_isucc),
      .e_id_live     (e_id_live),
      .req_ar        (req_ar),
      .rd_issue_push (rd_issue_push),
      .rd_issue_idx  (rd_issue_idx),
      .tw_push       (tw_push),
      .tw_push_idx   (tw_push_idx),
      .req_tw        (req_tw),
      .req_wsel_byp  (req_wsel_byp),
      .req_wsel_xts  (req_wsel_xts),
      .req_wsel_rmw  (req_wsel_rmw),
      .req_wsel_fwd  (req_wsel_fwd),
      .req_wsel_gcm  (req_wsel_gcm),
      .req_redo      (req_redo),
      .req_rsp       (req_rsp),
      .rsp_ready     (rsp_ready),
      .fin_now       (fin_e),
      .fail_valid    (fail_valid),
      .fail_idx      (fail_idx)
  );

  // Links, where a write accepted with a read counts as older
  sme_trk_link #(
      .NUM_TRK      (NUM_TRK),
      .NUM_PWT      (NUM_PWT),
      .ID_CHAIN     (1'b1),
      .PARTNER_OLDER(1'b1)
  ) u_link_rd (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (rd_acc),
      .in_idx       (rd_idx),
      .in_line      (rd_req.req.line),
      .in_axi_id    (rd_req.req.axi_id),
      .in_chain     (!rd_reject),
      .part_valid   (wr_alloc),
      .part_idx     (wr_idx),
      .part_line    (wr_req.req.line),
      .e_valid      (e_valid),
      .e_wr         (e_wr),
      .e_line       (e_line),
      .e_axi_id     (e_axi_id),
      .e_llive      (e_llive),
      .e_lsucc_valid(e_lsucc_valid),
      .e_isucc_valid(e_isucc_valid),
      .e_id_live    (e_id_live),
      .p_valid      (p_valid),
      .p_line       (p_line),
      .p_has_succ   (p_has_succ),
      .fin_e        (fin_e),
      .fin_p        (fin_p),
      .post_q_valid (post_q_valid),
      .post_q_idx   (post_q_idx),
      .post_q_slot  (post_q_slot),
      .out_valid    (link_rd_valid),
      .out_idx      (link_rd_idx),
      .out_wait     (link_rd_wait),
      .out_head     (link_rd_head),
      .lpred_e      (link_rd_lpred),
      .lpred_p      (link_rd_ppred),
      .ipred_e      (link_rd_ipred)
  );

  sme_trk_link #(
      .NUM_TRK      (NUM_TRK),
      .NUM_PWT      (NUM_PWT),
      .ID_CHAIN     (1'b0),
      .PARTNER_OLDER(1'b0)
  ) u_link_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .in_valid     (wr_alloc),
      .in_idx       (wr_idx),
      .in_line      (wr_req.req.line),
      .in_axi_id    (wr_req.req.axi_id),
      .in_chain     (1'b1),
      .part_valid   (rd_acc),
      .part_idx     (rd_idx),
      .part_line    (rd_req.req.line),
      .e_valid      (e_valid),
      .e_wr         (e_wr),
      .e_line       (e_line),
      .e_axi_id     (e_axi_id),
      .e_llive      (e_llive),
      .e_lsucc_valid(e_lsucc_valid),
      .e_isucc_valid(e_isucc_valid),
      .e_id_live    (e_id_live),
      .p_valid      (p_valid),
      .p_line       (p_line),
      .p_has_succ   (p_has_succ),
      .fin_e        (fin_e),
      .fin_p        (fin_p),
      .post_q_valid (post_q_valid),
      .post_q_idx   (post_q_idx),
      .post_q_slot  (post_q_slot),
      .out_valid    (link_wr_valid),
      .out_idx      (link_wr_idx),
      .out_wait     (link_wr_wait),
      .out_head     (link_wr_head),
      .lpred_e      (link_wr_lpred),
      .lpred_p      (link_wr_ppred),
      .ipred_e      (link_wr_ipred)
  );

  // Posted writes. A link written in the posting cycle moves with the line.
  always_comb begin
    post_succ_valid = e_lsucc_valid[post_idx];
    post_succ       = e_lsucc[post_idx];
    if (link_rd_lpred[post_idx]) begin
      post_succ_valid = 1'b1;
      post_succ       = link_rd_idx;
    end else if (link_wr_lpred[post_idx]) begin
      post_succ_valid = 1'b1;
      post_succ       = link_wr_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_q_valid <= 1'b0;
    end else begin
      post_q_valid <= post_valid;
    end
  end

  always_ff @(posedge clk) begin
    post_q_idx  <= post_idx;
    post_q_slot <= pwt_slot_idx;
  end

  sme_trk_pwt #(
      .NUM_TRK(NUM_TRK),
      .NUM_PWT(NUM_PWT),
      .NUM_BQ (NUM_BQ)
  ) u_pwt (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_avail     (pwt_slot_avail),
      .slot_idx       (pwt_slot_idx),
      .post_valid     (post_valid),
      .post_line      (e_line[post_idx]),
      .post_keyid     (e_keyid[post_idx]),
      .post_succ_valid(post_succ_valid),
      .post_succ      (post_succ),
      .post_bq        (e_bq[post_idx]),
      .lpred_rd       (link_rd_ppred),
      .rd_idx         (link_rd_idx),
      .lpred_wr       (link_wr_ppred),
      .wr_idx         (link_wr_idx),
      .b_valid        (dram.b_valid),
      .b_idx          (dram.b_idx),
      .b_resp         (dram.b_resp),
      .sent_valid     (bq_sent_valid),
      .sent_slot      (bq_sent_slot),
      .release_valid  (wr_release_valid),
      .release_slot   (wr_release_slot),
      .p_valid        (p_valid),
      .p_line         (p_line),
      .p_keyid        (p_keyid),
      .p_has_succ     (p_has_succ),
      .fin_now        (fin_p),
      .wake_valid     (pwt_wake_valid),
      .wake_idx       (pwt_wake_idx),
      .fail_valid     (log_wr_valid),
      .fail_slot      (log_wr_slot),
      .bq_err_valid   (bq_dram_err_valid),
      .bq_err_slot    (bq_dram_err_slot)
  );

  // DRAM reads. Plain reads go in the order they became ready and partial writes by
  // pick, taking turns when both wait.
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (3),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_ar_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(rd_issue_push),
      .push_idx  (rd_issue_idx),
      .pop_count (ar_pop),
      .head      (ar_head),
      .count     (ar_count)
  );

  // A dropped write that cannot get the read return buffer holds new reads
  assign ar_take = (!ar_valid || dram.ar_ready) && !drop_hold;
  assign rmw_turn_now = rmw_turn_q && rmw_ar_any;
  assign ar_pop = ar_take && (ar_count != '0) && !rmw_turn_now;

  sme_trk_pick #(
      .N(NUM_TRK)
  ) u_ar_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req_ar),
      .req_now    (req_ar),
      .attr       ('0),
      .take       (ar_take && ((ar_count == '0) || rmw_turn_now)),
      .pick_valid (ar_pick_valid),
      .pick_onehot(ar_pick_onehot),
      .pick_idx   (ar_pick_idx),
      // No attribute needed
      /* verilator lint_off PINCONNECTEMPTY */
      .pick_attr  (),
      /* verilator lint_on PINCONNECTEMPTY */
      .any_q      (rmw_ar_any)
  );

  always_comb begin
    pick_ar = ar_pick_onehot;
    if (ar_pop) begin
      pick_ar[ar_head[0]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid   <= 1'b0;
      rmw_turn_q <= 1'b0;
    end else begin
      ar_valid <= ar_pick_valid || ar_pop || (ar_valid && !dram.ar_ready);
      if (ar_pick_valid) begin
        rmw_turn_q <= 1'b0;
      end else if (ar_pop && rmw_ar_any) begin
        rmw_turn_q <= 1'b1;
      end
    end
  end

  // The line is taken with the index, because an entry keeps its line while it waits
  always_ff @(posedge clk) begin
    if (ar_pick_valid) begin
      ar_idx  <= ar_pick_idx;
      ar_line <= e_line[ar_pick_idx];
    end else if (ar_pop) begin
      ar_idx  <= ar_head[0];
      ar_line <= e_line[ar_head[0]];
    end
  end

  assign dram.ar_valid = ar_valid;
  assign dram.ar_idx   = SME_DRAM_IDX_W'(ar_idx);
  assign dram.ar_line  = ar_line;

  // Tweak requests, in acceptance order
  sme_trk_idxq #(
      .DEPTH     (NUM_TRK),
      .PUSH      (2),
      .POP       (1),
      .RESET_FULL(1'b0)
  ) u_tw_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(tw_push),
      .push_idx  (tw_push_idx),
      .pop_count (tw_pick_valid),
      .head      (tw_head),
      .count     (tw_count)
  );

  // Tweaks and GCM pads share the pad buffer's write port, so they are never offered to
  // the lanes in one cycle; when both wait they take turns. A tweak that the lane did not
  // take stays offered, and pads wait meanwhile, because a request must not be withdrawn.
  //
  // A tweak taken by sme_xts may wait there for its lane grant, so pads also wait until
  // sme_xts has reported the grant of every tweak it took. Their turn then lasts until
  // they have been offered, so that a stream of tweaks cannot keep them out.
  assign pad_allow = (!tw_valid || (pad_turn_q && !tw_stuck_q)) && (tw_inflight_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pad_turn_q    <= 1'b0;
      tw_stuck_q    <= 1'b0;
      tw_inflight_q <= '0;
    end else begin
      if (tw_valid && pad_want) begin
        pad_turn_q <= pad_turn_q ? !pad_allow : 1'b1;
      end
      tw_stuck_q <= xts.tw_valid && !xts.tw_ready;
      tw_inflight_q <= tw_inflight_q + 2'(xts.tw_valid && xts.tw_ready) - 2'(xts.tw_grant);
    end
  end

  assign tw_take       = !tw_valid || (xts.tw_ready && xts.tw_valid);
  assign tw_pick_valid = tw_take && (tw_count != '0);
  assign tw_pick_idx   = tw_head[0];

  always_comb begin
    pick_tw = '0;
    if (tw_pick_valid) begin
      pick_tw[tw_pick_idx] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tw_valid <= 1'b0;
    end else begin
      tw_valid <= tw_pick_valid || (tw_valid && !(xts.tw_valid && xts.tw_ready));
    end
  end

  always_ff @(posedge clk) begin
    if (tw_pick_valid) begin
      tw_idx   <= tw_pick_idx;
      tw_keyid <= e_keyid[tw_pick_idx];
      tw_line  <= e_line[tw_pick_idx];
    end
  end

  assign xts.tw_valid = tw_valid && (tw_stuck_q || !(pad_want && pad_turn_q));
  assign xts.tw_entry = SME_TRK_IDX_W'(tw_idx);
  assign xts.tw_keyid = tw_keyid;
  assign xts.tw_line = tw_line;

  // Pad and tweak buffer, read side first on the read port. The address is selected by
  // the port grant, which comes from flops, and not by the read side's pick, which
  // comes late out of its picker.
  assign buf_rd_en = ptb_rd_en_rd || ptb_rd_en_wr;
  assign buf_rd_addr = ptb_free_wr ? ptb_rd_addr_wr : ptb_rd_addr_rd;

  sme_ram_1r1w #(
      .DEPTH(NUM_TRK),
      .WIDTH(SME_DATA_W)
  ) u_ptb (
      .clk    (clk),
      .wr_en  (xts.tw_rsp_valid || pad_rsp_valid),
      .wr_addr(pad_rsp_valid ? pad_rsp_idx : IDX_W'(xts.tw_rsp_entry)),
      .wr_data(pad_rsp_valid ? pad_rsp_data : xts.tw_rsp_tweaks),
      .rd_en  (buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(ptb_rd_data)
  );

  // Counters, MAC slots, pads and masks of GCM lines
  sme_trk_gcm #(
      .NUM_TRK      (NUM_TRK),
      .MAC_WRITE_ACK(MAC_WRITE_ACK)
  ) u_gcm (
      .clk          (clk),
      .rst_n        (rst_n),
      .prot_size_sel(cfg.cfg.prot_size_sel),
      .e_line       (e_line),
      .e_keyid      (e_keyid),
      .start        (g_start),
      .start_inc    (g_start_inc),
      .start_keep   (g_start_keep),
      .again        (g_again),
      .again_go     (g_again_go),
      .derr_valid   (derr_valid),
      .derr_idx     (derr_idx),
      .meta         (meta),
      .aes_rd       (gcm_rd),
      .aes_wr       (gcm_wr),
      .aes_mask     (mask),
      .pad_allow    (pad_allow),
      .pad_want     (pad_want),
      .pad_rsp_valid(pad_rsp_valid),
      .pad_rsp_idx  (pad_rsp_idx),
      .pad_rsp_data (pad_rsp_data),
      .wtag_valid   (wtag_valid),
      .wtag_idx     (wtag_idx),
      .wtag         (wtag),
      .buf_rd_en    (buf_rd_en),
      .buf_rd_addr  (buf_rd_addr),
      .mask_rd_data (mask_rd_data),
      .slot_rd_data (slot_rd_data),
      .g_ready      (g_ready),
      .g_pend       (g_pend),
      .g_zero       (g_zero),
      .g_mfail      (g_mfail),
      .g_derr       (g_derr),
      .g_mac_done   (g_mac_done),
      .drop_valid   (drop_valid),
      .drop_idx     (drop_idx),
      .drop_take    (drop_take),
      .ovf_valid    (ovf_valid),
      .ovf_idx      (ovf_idx)
  );

  // Pages under re-encryption
  sme_trk_hold #(
      .NUM_TRK(NUM_TRK),
      .NUM_PWT(NUM_PWT)
  ) u_hold (
      .clk      (clk),
      .rst_n    (rst_n),
      .e_state  (e_state),
      .e_line   (e_line),
      .e_keyid  (e_keyid),
      .e_valid  (e_valid),
      .e_wr     (e_wr),
      .e_gcm    (e_gcm),
      .g_pend   (g_pend),
      .p_valid  (p_valid),
      .p_line   (p_line),
      .go       (hold_go),
      .ovf_valid(ovf_valid),
      .ovf_idx  (ovf_idx),
      .pick_ar  (pick_ar),
      .block    (hold_block),
      .held     (hold_held),
      .retry    (hold_retry),
      .keep     (hold_keep),
      .ar_want  (hold_ar),
      .busy     (hold_busy),
      .rekey    (rekey)
  );

  // Read side
  sme_trk_rdp #(
      .NUM_TRK (NUM_TRK),
      .LQ_DEPTH(LQ_DEPTH)
  ) u_rdp (
      .clk             (clk),
      .rst_n           (rst_n),
      .dram_r_valid    (dram.r_valid),
      .dram_r_idx      (dram.r_idx),
      .dram_r_data     (dram.r_data),
      .dram_r_resp     (dram.r_resp),
      .dram_r_poison   (dram.r_poison),
      .e_xts           (e_xts),
      .e_gcm           (e_gcm),
      .g_ready         (g_ready),
      .g_zero          (g_zero),
      .g_mfail         (g_mfail),
      .g_derr          (g_derr),
      .e_rmw           (e_rmw),
      .e_has_tw        (e_has_tw),
      .e_last          (e_last),
      .e_err           (e_err),
      .e_reject        (e_reject),
      .e_keyid         (e_keyid),
      .e_line          (e_line),
      .e_axi_id        (e_axi_id),
      .req_redo        (req_redo),
      .req_rsp         (req_rsp),
      .rsp_ready       (rsp_ready),
      .e_isucc_valid   (e_isucc_valid),
      .e_isucc         (e_isucc),
      .pick_redo       (pick_redo),
      .pick_rsp        (pick_rsp),
      .direct_valid    (direct_valid),
      .gdirect_valid   (gdirect_valid),
      .direct_idx      (direct_idx),
      .rrb_valid       (rrb_valid),
      .rrb_idx         (rrb_idx),
      .rrb_kind        (rrb_kind),
      .rrb_rmw         (rrb_rmw),
      .park_valid      (park_valid),
      .park_idx        (park_idx),
      .rsp_done_valid  (rsp_done_valid),
      .rsp_done_idx    (rsp_done_idx),
      .id_wake_valid   (id_wake_valid),
      .id_wake_idx     (id_wake_idx),
      .xts_rd_valid    (xts.rd_valid),
      .xts_rd_ready    (xts.rd_ready),
      .xts_rd_entry    (xts.rd_entry),
      .xts_rd_keyid    (xts.rd_keyid),
      .xts_rd_data     (xts.rd_data),
      .xts_rd_tweaks   (xts.rd_tweaks),
      .xts_rd_rsp_valid(xts.rd_rsp_valid),
      .xts_rd_rsp_entry(xts.rd_rsp_entry),
      .xts_rd_rsp_data (xts.rd_rsp_data),
      .xts_rd_grant    (xts.rd_grant),
      .ghash           (ghash_rd),
      .mask_rd_data    (mask_rd_data),
      .slot_rd_data    (slot_rd_data),
      .derr_valid      (derr_valid),
      .derr_idx        (derr_idx),
      .drop_valid      (drop_valid),
      .drop_idx        (drop_idx),
      .drop_take       (drop_take),
      .drop_hold       (drop_hold),
      .ptb_rd_en       (ptb_rd_en_rd),
      .ptb_rd_addr     (ptb_rd_addr_rd),
      .ptb_rd_data     (ptb_rd_data),
      .ptb_free_wr     (ptb_free_wr),
      .rrb_free_wr     (rrb_free_wr),
      .rmw_block       (rmw_block),
      .rrb_rd_en_wr    (rrb_rd_en_wr),
      .rrb_rd_addr_wr  (rrb_rd_addr_wr),
      .rrb_rd_data     (rrb_rd_data),
      .r_valid         (rsp.r_valid),
      .r_ready         (rsp.r_ready),
      .r_id            (rsp.r_id),
      .r_data          (rsp.r_data),
      .r_resp          (rsp.r_resp),
      .r_last          (rsp.r_last),
      .r_poison        (rsp.r_poison),
      .fail_valid      (log_rd_valid),
      .fail_idx        (log_rd_idx),
      .fail_poison     (log_rd_poison),
      .tag_fail_valid  (log_tag_valid),
      .tag_fail_idx    (log_tag_idx)
  );

  // Write side
  sme_trk_wrp #(
      .NUM_TRK  (NUM_TRK),
      .NUM_PWT  (NUM_PWT),
      .WOQ_DEPTH(WOQ_DEPTH)
  ) u_wrp (
      .clk             (clk),
      .rst_n           (rst_n),
      .wdb_wr_en       (wr_alloc),
      .wdb_wr_addr     (wr_idx),
      .wdb_wr_data     (wr_req.req.data),
      .wdb_wr_strb     (wr_req.req.strb),
      .e_keyid         (e_keyid),
      .e_line          (e_line),
      .e_poison        (e_poison),
      .req_wsel_byp    (req_wsel_byp),
      .req_wsel_xts    (req_wsel_xts),
      .req_wsel_rmw    (req_wsel_rmw),
      .req_wsel_fwd    (req_wsel_fwd),
      .req_wsel_gcm    (req_wsel_gcm),
      .e_gcm           (e_gcm),
      .g_mac_done      (g_mac_done),
      .tw_rsp_valid    (xts.tw_rsp_valid),
      .tw_rsp_idx      (IDX_W'(xts.tw_rsp_entry)),
      .tw_rsp_tweaks   (xts.tw_rsp_tweaks),
      .pick_wsel       (pick_wsel),
      .ptb_free_wr     (ptb_free_wr),
      .ptb_rd_en       (ptb_rd_en_wr),
      .ptb_rd_addr     (ptb_rd_addr_wr),
      .ptb_rd_data     (ptb_rd_data),
      .rrb_free_wr     (rrb_free_wr),
      .rrb_rd_en       (rrb_rd_en_wr),
      .rrb_rd_addr     (rrb_rd_addr_wr),
      .rrb_rd_data     (rrb_rd_data),
      .rmw_block       (rmw_block),
      .mask_rd_data    (mask_rd_data),
      .ghash           (ghash_wr),
      .wtag_valid      (wtag_valid),
      .wtag_idx        (wtag_idx),
      .wtag            (wtag),
      .xts_wr_valid    (xts.wr_valid),
      .xts_wr_ready    (xts.wr_ready),
      .xts_wr_entry    (xts.wr_entry),
      .xts_wr_keyid    (xts.wr_keyid),
      .xts_wr_data     (xts.wr_data),
      .xts_wr_tweaks   (xts.wr_tweaks),
      .xts_wr_rsp_valid(xts.wr_rsp_valid),
      .xts_wr_rsp_entry(xts.wr_rsp_entry),
      .xts_wr_rsp_data (xts.wr_rsp_data),
      .dram_w_valid    (dram.w_valid),
      .dram_w_ready    (dram.w_ready),
      .dram_w_idx      (dram.w_idx),
      .dram_w_line     (dram.w_line),
      .dram_w_data     (dram.w_data),
      .dram_w_strb     (dram.w_strb),
      .dram_w_poison   (dram.w_poison),
      .slot_avail      (pwt_slot_avail),
      .slot_idx        (pwt_slot_idx),
      .post_valid      (post_valid),
      .post_idx        (post_idx)
  );

  // Log
  sme_trk_log #(
      .NUM_TRK(NUM_TRK),
      .NUM_PWT(NUM_PWT)
  ) u_log (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_fail_valid   (log_rd_valid),
      .rd_fail_idx     (log_rd_idx),
      .rd_fail_poison  (log_rd_poison),
      .tag_fail_valid  (log_tag_valid),
      .tag_fail_idx    (log_tag_idx),
      .e_line          (e_line),
      .e_keyid         (e_keyid),
      .finish_valid    ({fail_valid, rsp_done_valid}),
      .finish_idx      ({fail_idx, rsp_done_idx}),
      .free_valid      (finish_free),
      .rd_release_valid(rd_release_valid),
      .rd_release_idx  (rd_release_idx),
      .wr_fail_valid   (log_wr_valid),
      .wr_fail_slot    (log_wr_slot),
      .p_line          (p_line),
      .p_keyid         (p_keyid),
      .wr_release_valid(wr_release_valid),
      .wr_release_slot (wr_release_slot),
      .log_valid       (log_valid),
      .log_entry       (log_entry)
  );

  assign log.valid     = log_valid;
  assign log.log_class = log_entry.log_class;
  assign log.line      = log_entry.line;
  assign log.keyid     = log_entry.keyid;

  // Key drain. The entry scan is a cycle old, so lines accepted in the last two
  // cycles and a key ID that has just changed count as busy on their own.
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      busy_vec[i] = e_valid[i] && (e_keyid[i] == keyctl.hold_keyid) &&
          (((e_state[i] != SME_TST_DONE) && (e_state[i] != SME_TST_RSP)) ||
           e_tw_pend[i] || req_tw[i] || (e_gcm[i] && g_pend[i]));
    end
  end

  assign acc_match = (rd_acc && (rd_req.req.keyid == keyctl.hold_keyid)) ||
                     (wr_acc && (wr_req.req.keyid == keyctl.hold_keyid));
  assign hold_new = keyctl.hold_valid && (!hold_valid_q || (keyctl.hold_keyid != hold_keyid_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q       <= 1'b0;
      acc_match_q  <= 1'b0;
      hold_valid_q <= 1'b0;
      hold_keyid_q <= '0;
      hold_new_q   <= 1'b0;
    end else begin
      busy_q       <= |busy_vec;
      acc_match_q  <= acc_match;
      hold_valid_q <= keyctl.hold_valid;
      hold_keyid_q <= keyctl.hold_keyid;
      hold_new_q   <= hold_new;
    end
  end

  // A re-encryption may touch lines of any key ID, so every update waits for it
  assign keyctl.trk_busy = keyctl.hold_valid &&
      (busy_q || acc_match || acc_match_q || hold_new || hold_new_q || hold_busy);

endmodule
