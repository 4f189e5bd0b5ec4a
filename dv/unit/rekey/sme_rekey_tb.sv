// Flat-port harness around sme_rekey for the C++ testbench
module sme_rekey_tb
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Region registers
    input logic [                               2:0] prot_size_sel,
    input logic [SME_ADDR_W-1:SME_REGION_LOG2_MIN-2] meta_base,

    // Build command
    input  logic build_start,
    output logic build_done,
    output logic build_failed,

    // Metadata cache invalidation
    output logic inval_req,
    input  logic inval_done,

    // AES data group requester
    output logic                                         aes_req_valid,
    input  logic                                         aes_req_ready,
    output sme_keyid_t                                   aes_req_keyid,
    output logic                                         aes_req_internal,
    output logic       [                            1:0] aes_req_key_sel,
    output logic       [SME_LINE_BLOCKS*SME_BLOCK_W-1:0] aes_req_data,
    input  logic                                         aes_rsp_valid,
    input  logic       [SME_LINE_BLOCKS*SME_BLOCK_W-1:0] aes_rsp_data,

    // GHASH client
    output logic                      ghash_req_valid,
    input  logic                      ghash_req_ready,
    output logic                      ghash_req_meta,
    output logic                      ghash_req_internal,
    output sme_data_t                 ghash_req_data,
    output logic      [SME_TAG_W-1:0] ghash_req_mask,
    input  logic                      ghash_rsp_valid,
    input  logic      [SME_TAG_W-1:0] ghash_rsp_tag,

    // DRAM client
    output logic                dram_ar_valid,
    output logic                dram_w_valid,
    input  logic                dram_w_ready,
    output sme_dram_idx_t       dram_w_idx,
    output sme_line_t           dram_w_line,
    output sme_data_t           dram_w_data,
    output sme_strb_t           dram_w_strb,
    output logic                dram_w_poison,
    input  logic                dram_b_valid,
    input  sme_dram_idx_t       dram_b_idx,
    input  logic          [1:0] dram_b_resp
);

  sme_cfg_if cfg_bus ();
  sme_build_if build_bus ();
  sme_inval_if inval_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_bus ();
  sme_ghash_if ghash_bus ();
  sme_dram_if dram_bus ();

  // No page overflows in a build run, so the re-encryption side is tied off
  sme_keyctl_if keyctl_bus ();
  sme_rekey_if rekey_bus ();
  sme_meta_if meta_bus ();
  sme_log_if log_in_bus ();
  sme_log_if log_bus ();
  /* verilator lint_off UNUSEDSIGNAL */
  logic unpin_valid;
  sme_line_t unpin_line;
  logic page_done;
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar key = 0; key < SME_MAX_KEYS; key++) begin : g_mode
    assign keyctl_bus.mode[key] = SME_MODE_OFF;
  end
  assign keyctl_bus.hold_apply = 1'b0;
  assign rekey_bus.ovf_valid = 1'b0;
  assign rekey_bus.ovf_line = '0;
  assign rekey_bus.ovf_keyid = '0;
  assign rekey_bus.ovf_entry = '0;
  assign rekey_bus.quiet = 1'b0;
  assign meta_bus.ctr_req_ready = 1'b0;
  assign meta_bus.ctr_rsp_valid = 1'b0;
  assign meta_bus.ctr_rsp_entry = '0;
  assign meta_bus.ctr_rsp_major = '0;
  assign meta_bus.ctr_rsp_minor = '0;
  assign meta_bus.ctr_rsp_overflow = 1'b0;
  assign meta_bus.ctr_rsp_fail = 1'b0;
  assign meta_bus.ctr_rsp_line = '0;
  assign meta_bus.mac_req_ready = 1'b0;
  assign meta_bus.mac_rsp_valid = 1'b0;
  assign meta_bus.mac_rsp_entry = '0;
  assign meta_bus.mac_rsp_slot = '0;
  assign meta_bus.mac_rsp_fail = 1'b0;
  assign log_in_bus.valid = 1'b0;
  assign log_in_bus.log_class = SME_LOG_NONE;
  assign log_in_bus.line = '0;
  assign log_in_bus.keyid = '0;

  // Only the region fields matter to the build
  always_comb begin
    cfg_bus.cfg               = '0;
    cfg_bus.cfg.valid         = 1'b1;
    cfg_bus.cfg.prot_size_sel = prot_size_sel;
    cfg_bus.cfg.meta_base     = meta_base;
  end

  assign build_bus.start     = build_start;
  assign build_done          = build_bus.done;
  assign build_failed        = build_bus.failed;

  assign inval_req           = inval_bus.req;
  assign inval_bus.done      = inval_done;

  assign aes_req_valid       = aes_bus.req_valid;
  assign aes_bus.req_ready   = aes_req_ready;
  assign aes_req_keyid       = aes_bus.req_keyid;
  assign aes_req_internal    = aes_bus.req_internal;
  assign aes_req_key_sel     = aes_bus.req_key_sel;
  assign aes_req_data        = aes_bus.req_data;
  assign aes_bus.rsp_valid   = aes_rsp_valid;
  assign aes_bus.rsp_data    = aes_rsp_data;
  assign aes_bus.rsp_tag     = '0;

  assign ghash_req_valid     = ghash_bus.req_valid;
  assign ghash_bus.req_ready = ghash_req_ready;
  assign ghash_req_meta      = ghash_bus.req_meta;
  assign ghash_req_internal  = ghash_bus.req_internal;
  assign ghash_req_data      = ghash_bus.req_data;
  assign ghash_req_mask      = ghash_bus.req_mask;
  assign ghash_bus.rsp_valid = ghash_rsp_valid;
  assign ghash_bus.rsp_entry = '0;
  assign ghash_bus.rsp_tag   = ghash_rsp_tag;
  assign ghash_bus.rsp_match = 1'b0;

  assign dram_ar_valid       = dram_bus.ar_valid;
  assign dram_bus.ar_ready   = 1'b0;
  assign dram_w_valid        = dram_bus.w_valid;
  assign dram_bus.w_ready    = dram_w_ready;
  assign dram_w_idx          = dram_bus.w_idx;
  assign dram_w_line         = dram_bus.w_line;
  assign dram_w_data         = dram_bus.w_data;
  assign dram_w_strb         = dram_bus.w_strb;
  assign dram_w_poison       = dram_bus.w_poison;
  assign dram_bus.r_valid    = 1'b0;
  assign dram_bus.r_idx      = '0;
  assign dram_bus.r_data     = '0;
  assign dram_bus.r_resp     = SME_RESP_OKAY;
  assign dram_bus.r_poison   = 1'b0;
  assign dram_bus.b_valid    = dram_b_valid;
  assign dram_bus.b_idx      = dram_b_idx;
  assign dram_bus.b_resp     = sme_resp_e'(dram_b_resp);

  sme_rekey #(
      .NUM_KEYS(SME_MAX_KEYS)
  ) u_rekey (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .build      (build_bus),
      .inval      (inval_bus),
      .keyctl     (keyctl_bus),
      .trk        (rekey_bus),
      .meta       (meta_bus),
      .aes        (aes_bus),
      .ghash      (ghash_bus),
      .dram       (dram_bus),
      .log_in     (log_in_bus),
      .log        (log_bus),
      .unpin_valid(unpin_valid),
      .unpin_line (unpin_line),
      .page_done  (page_done)
  );

endmodule
