// Flat-port harness around sme_mcache, sme_walk and sme_ghash for the C++ testbench
module sme_meta_tb
  import sme_pkg::*;
#(
    parameter int unsigned META_KB = 16
) (
    input logic clk,
    input logic rst_n,

    input logic                                      cfg_valid,
    input logic [  SME_ADDR_W-1:SME_REGION_LOG2_MIN] cfg_prot_base,
    input logic [                               2:0] cfg_size_sel,
    input logic [SME_ADDR_W-1:SME_REGION_LOG2_MIN-2] cfg_meta_base,
    input logic                                      run,

    // Tracker
    input  logic                            ctr_req_valid,
    output logic                            ctr_req_ready,
    input  logic                            ctr_req_inc,
    input  sme_line_t                       ctr_req_line,
    input  logic       [               6:0] ctr_req_entry,
    output logic                            ctr_rsp_valid,
    output logic       [               6:0] ctr_rsp_entry,
    output logic       [   SME_MAJOR_W-1:0] ctr_rsp_major,
    output logic       [   SME_MINOR_W-1:0] ctr_rsp_minor,
    output logic                            ctr_rsp_overflow,
    output logic                            ctr_rsp_fail,
    output logic                            ctr_rsp_again,
    output logic                            ctr_ans_valid,
    output logic       [               6:0] ctr_ans_entry,
    output logic       [   SME_MAJOR_W-1:0] ctr_ans_major,
    output logic       [   SME_MINOR_W-1:0] ctr_ans_minor,
    output logic                            ctr_ans_overflow,
    output logic                            ctr_ans_fail,
    output logic                            ctr_ans_again,
    input  logic                            mac_req_valid,
    output logic                            mac_req_ready,
    input  logic                            mac_req_write,
    input  sme_line_t                       mac_req_line,
    input  logic       [     SME_TAG_W-1:0] mac_req_tag,
    input  sme_keyid_t                      mac_req_keyid,
    input  logic       [               6:0] mac_req_entry,
    output logic                            mac_rsp_valid,
    output logic       [               6:0] mac_rsp_entry,
    output logic       [SME_MAC_SLOT_W-1:0] mac_rsp_slot,
    output logic                            mac_rsp_fail,
    output logic                            mac_rsp_again,
    output logic                            mac_ans_valid,
    output logic       [               6:0] mac_ans_entry,
    output logic       [SME_MAC_SLOT_W-1:0] mac_ans_slot,
    output logic                            mac_ans_fail,
    output logic                            mac_ans_again,

    // Invalidation and the internal-key commit's wait
    input  logic inval_req,
    output logic inval_done,
    input  logic internal_pending,
    output logic meta_busy,

    // DRAM, port 0 for MSHRs and port 1 for eviction walks
    output logic [1:0]                     ar_valid,
    input  logic [1:0]                     ar_ready,
    output logic [1:0][SME_DRAM_IDX_W-1:0] ar_idx,
    output logic [1:0][    SME_LINE_W-1:0] ar_line,
    output logic [1:0]                     w_valid,
    input  logic [1:0]                     w_ready,
    output logic [1:0][SME_DRAM_IDX_W-1:0] w_idx,
    output logic [1:0][    SME_LINE_W-1:0] w_line,
    output logic [1:0][    SME_DATA_W-1:0] w_data,
    output logic [1:0][    SME_STRB_W-1:0] w_strb,
    input  logic [1:0]                     r_valid,
    input  logic [1:0][SME_DRAM_IDX_W-1:0] r_idx,
    input  logic [1:0][    SME_DATA_W-1:0] r_data,
    input  logic [1:0]                     r_poison,
    input  logic [1:0]                     r_error,
    input  logic [1:0]                     b_valid,
    input  logic [1:0][SME_DRAM_IDX_W-1:0] b_idx,

    // AES mask lane
    output logic                   aes_req_valid,
    input  logic                   aes_req_ready,
    output logic [SME_BLOCK_W-1:0] aes_req_data,
    output logic [            7:0] aes_req_tag,
    output logic                   aes_req_internal,
    input  logic                   aes_rsp_valid,
    input  logic [SME_BLOCK_W-1:0] aes_rsp_data,
    input  logic [            7:0] aes_rsp_tag,

    // Other GHASH clients (tracker read, tracker write, rekey), kept busy
    input  logic [2:0] ghash_busy,
    output logic [2:0] ghash_busy_grant,
    output logic [2:0] ghash_busy_rsp,
    output logic       ghash_meta_wait,
    output logic       ghash_meta_grant,
    output logic       ghash_meta_rsp,

    // GHASH powers of the internal key
    output logic                              hpow_valid,
    output logic                              hpow_internal,
    input  logic [SME_HPOW_N*SME_BLOCK_W-1:0] hpow_data,

    // Log
    output logic            log_valid,
    output logic      [3:0] log_class,
    output sme_line_t       log_line,

    // Build image of lines read before any write, for the trust checker
    input logic [1:0]                 seed_valid,
    input logic [1:0][SME_LINE_W-1:0] seed_line,
    input logic [1:0][SME_DATA_W-1:0] seed_data
);

  sme_cfg_if cfg_bus ();
  sme_run_if run_bus ();
  sme_meta_if meta_bus ();
  sme_inval_if inval_bus ();
  sme_dram_if dram_bus[2] ();
  sme_walk_if walk_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_bus ();
  sme_ghash_if ghash_bus ();
  sme_ghash_if ghash_busy_bus[3] ();
  sme_hpow_if hpow_bus ();
  sme_log_if log_bus ();
  sme_stat_if stat_bus ();
  sme_keyctl_if keyctl_bus ();

  always_comb begin
    cfg_bus.cfg = '0;
    cfg_bus.cfg.valid = cfg_valid;
    cfg_bus.cfg.prot_base = cfg_prot_base;
    cfg_bus.cfg.prot_size_sel = cfg_size_sel;
    cfg_bus.cfg.meta_base = cfg_meta_base;
    cfg_bus.cfg.built = 1'b1;
    cfg_bus.cfg.meta_reads = 1'b1;
  end
  assign run_bus.run = run;
  assign keyctl_bus.internal_pending = internal_pending;
  assign meta_busy = keyctl_bus.meta_busy;

  assign meta_bus.ctr_req_valid = ctr_req_valid;
  assign meta_bus.ctr_req_inc = ctr_req_inc;
  assign meta_bus.ctr_req_line = ctr_req_line;
  assign meta_bus.ctr_req_keyid = '0;
  assign meta_bus.ctr_req_roll = 1'b0;
  assign meta_bus.ctr_req_entry = ctr_req_entry;
  assign ctr_req_ready = meta_bus.ctr_req_ready;
  assign ctr_rsp_valid = meta_bus.ctr_rsp_valid;
  assign ctr_rsp_entry = meta_bus.ctr_rsp_entry;
  assign ctr_rsp_major = meta_bus.ctr_rsp_major;
  assign ctr_rsp_minor = meta_bus.ctr_rsp_minor;
  assign ctr_rsp_overflow = meta_bus.ctr_rsp_overflow;
  assign ctr_rsp_fail = meta_bus.ctr_rsp_fail;
  assign ctr_rsp_again = meta_bus.ctr_rsp_again;
  assign ctr_ans_valid = meta_bus.ctr_ans_valid;
  assign ctr_ans_entry = meta_bus.ctr_ans_entry;
  assign ctr_ans_major = meta_bus.ctr_ans_major;
  assign ctr_ans_minor = meta_bus.ctr_ans_minor;
  assign ctr_ans_overflow = meta_bus.ctr_ans_overflow;
  assign ctr_ans_fail = meta_bus.ctr_ans_fail;
  assign ctr_ans_again = meta_bus.ctr_ans_again;
  assign meta_bus.mac_req_valid = mac_req_valid;
  assign meta_bus.mac_req_write = mac_req_write;
  assign meta_bus.mac_req_line = mac_req_line;
  assign meta_bus.mac_req_tag = mac_req_tag;
  assign meta_bus.mac_req_keyid = mac_req_keyid;
  assign meta_bus.mac_req_entry = mac_req_entry;
  assign mac_req_ready = meta_bus.mac_req_ready;
  assign mac_rsp_valid = meta_bus.mac_rsp_valid;
  assign mac_rsp_entry = meta_bus.mac_rsp_entry;
  assign mac_rsp_slot = meta_bus.mac_rsp_slot;
  assign mac_rsp_fail = meta_bus.mac_rsp_fail;
  assign mac_rsp_again = meta_bus.mac_rsp_again;
  assign mac_ans_valid = meta_bus.mac_ans_valid;
  assign mac_ans_entry = meta_bus.mac_ans_entry;
  assign mac_ans_slot = meta_bus.mac_ans_slot;
  assign mac_ans_fail = meta_bus.mac_ans_fail;
  assign mac_ans_again = meta_bus.mac_ans_again;

  assign inval_bus.req = inval_req;
  assign inval_done = inval_bus.done;

  for (genvar p = 0; p < 2; p++) begin : g_dram
    assign ar_valid[p] = dram_bus[p].ar_valid;
    assign ar_idx[p] = dram_bus[p].ar_idx;
    assign ar_line[p] = dram_bus[p].ar_line;
    assign dram_bus[p].ar_ready = ar_ready[p];
    assign w_valid[p] = dram_bus[p].w_valid;
    assign w_idx[p] = dram_bus[p].w_idx;
    assign w_line[p] = dram_bus[p].w_line;
    assign w_data[p] = dram_bus[p].w_data;
    assign w_strb[p] = dram_bus[p].w_strb;
    assign dram_bus[p].w_ready = w_ready[p];
    assign dram_bus[p].r_valid = r_valid[p];
    assign dram_bus[p].r_idx = r_idx[p];
    assign dram_bus[p].r_data = r_data[p];
    assign dram_bus[p].r_resp = r_error[p] ? SME_RESP_SLVERR : SME_RESP_OKAY;
    assign dram_bus[p].r_poison = r_poison[p];
    assign dram_bus[p].b_valid = b_valid[p];
    assign dram_bus[p].b_idx = b_idx[p];
    assign dram_bus[p].b_resp = SME_RESP_OKAY;
  end

  assign aes_req_valid = aes_bus.req_valid;
  assign aes_req_data = aes_bus.req_data;
  assign aes_req_tag = aes_bus.req_tag;
  assign aes_req_internal = aes_bus.req_internal;
  assign aes_bus.req_ready = aes_req_ready;
  assign aes_bus.rsp_valid = aes_rsp_valid;
  assign aes_bus.rsp_data = aes_rsp_data;
  assign aes_bus.rsp_tag = aes_rsp_tag;

  for (genvar c = 0; c < 3; c++) begin : g_ghash_busy
    assign ghash_busy_bus[c].req_valid = ghash_busy[c];
    assign ghash_busy_bus[c].req_meta = 1'b0;
    assign ghash_busy_bus[c].req_keyid = sme_keyid_t'(c + 1);
    assign ghash_busy_bus[c].req_internal = 1'b0;
    assign ghash_busy_bus[c].req_line = '1;
    assign ghash_busy_bus[c].req_data = '1;
    assign ghash_busy_bus[c].req_mask = '0;
    assign ghash_busy_bus[c].req_expect = '0;
    assign ghash_busy_bus[c].req_entry = 8'hff;
    assign ghash_busy_grant[c] = ghash_busy[c] && ghash_busy_bus[c].req_ready;
    assign ghash_busy_rsp[c] = ghash_busy_bus[c].rsp_valid;
  end
  assign ghash_meta_wait = ghash_bus.req_valid && !ghash_bus.req_ready;
  assign ghash_meta_grant = ghash_bus.req_valid && ghash_bus.req_ready;
  assign ghash_meta_rsp = ghash_bus.rsp_valid;

  assign hpow_valid = hpow_bus.valid;
  assign hpow_internal = hpow_bus.internal;
  assign hpow_bus.hpow = hpow_data;

  assign log_valid = log_bus.valid;
  assign log_class = log_bus.log_class;
  assign log_line = log_bus.line;

  sme_mcache #(
      .META_KB(META_KB)
  ) u_mcache (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .run        (run_bus),
      .meta       (meta_bus),
      .inval      (inval_bus),
      .dram       (dram_bus[0]),
      .walk       (walk_bus),
      .stat       (stat_bus),
      .keyctl     (keyctl_bus),
      .pin_enable (1'b0),
      .unpin_valid(1'b0),
      .unpin_line ('0)
  );

  sme_walk u_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .run  (run_bus),
      .walk (walk_bus),
      .dram (dram_bus[1]),
      .aes  (aes_bus),
      .ghash(ghash_bus),
      .log  (log_bus)
  );

  sme_ghash u_ghash (
      .clk   (clk),
      .rst_n (rst_n),
      .trk_rd(ghash_busy_bus[0]),
      .trk_wr(ghash_busy_bus[1]),
      .meta  (ghash_bus),
      .rekey (ghash_busy_bus[2]),
      .hpow  (hpow_bus)
  );

  // Trust checker, fed with the writes of both DRAM ports and the testbench's build image
  logic [3:0]                 image_valid;
  logic [3:0][SME_LINE_W-1:0] image_line;
  logic [3:0][SME_DATA_W-1:0] image_data;
  always_comb begin
    for (int p = 0; p < 2; p++) begin
      image_valid[p] = w_valid[p] && w_ready[p];
      image_line[p]  = w_line[p];
      image_data[p]  = w_data[p];
    end
    image_valid[3:2] = seed_valid;
    image_line[3:2]  = seed_line;
    image_data[3:2]  = seed_data;
  end

  sme_meta_trust_chk #(
      .IMAGE_PORTS(4)
  ) u_meta_trust_chk (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bus.cfg),
      .inval_done     (inval_bus.done),
      .aw_valid       (1'b0),
      .aw_ready       (1'b0),
      .aw_line        ('0),
      .aw_len         ('0),
      .w_valid        (1'b0),
      .w_ready        (1'b0),
      .w_data         ('0),
      .w_strb         ('0),
      .image_valid    (image_valid),
      .image_line     (image_line),
      .image_data     (image_data),
      .mshr_state     (u_mcache.u_mshr.state),
      .mshr_line      (u_mcache.u_mshr.line),
      .mshr_mac       (u_mcache.u_mshr.mac),
      .mshr_data      (u_mcache.u_mshr.data),
      .mshr_dirty     (u_mcache.u_mshr.dirty),
      .mshr_bump      (u_mcache.u_mshr.bump_land),
      .mshr_bump_idx  (u_mcache.u_mshr.bump_land_idx),
      .mshr_bump_slot (u_mcache.u_mshr.bump_land_slot),
      .mshr_minor     (u_mcache.u_mshr.c_write),
      .mshr_minor_idx (u_mcache.u_mshr.c_write_idx),
      .mshr_minor_slot(u_mcache.u_mshr.c_write_slot),
      .mshr_minor_new (u_mcache.u_mshr.c_write_minor),
      .walk           (walk_bus),
      .aes_take       (aes_bus.req_valid && aes_bus.req_ready),
      .aes_j0         (aes_bus.req_data),
      .aes_id         (aes_bus.req_tag),
      .ghash_take     (ghash_bus.req_valid && ghash_bus.req_ready),
      .ghash_line     (ghash_bus.req_line),
      .ghash_data     (ghash_bus.req_data),
      .ghash_id       (ghash_bus.req_entry),
      .ghash_rsp_valid(ghash_bus.rsp_valid),
      .ghash_rsp_id   (ghash_bus.rsp_entry),
      .ghash_rsp_match(ghash_bus.rsp_match),
      .top_version    (u_walk.u_top.top),
      .top_bump_valid (u_walk.u_top.pend),
      .top_bump_index (u_walk.u_top.pend_idx),
      .top_bump_value (u_walk.u_top.pend_version)
  );

endmodule
