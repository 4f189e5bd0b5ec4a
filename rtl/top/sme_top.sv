// Sangamon-MEE top level. It only wires the units together; every port is flat.
module sme_top
  import sme_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128,
    parameter int unsigned NUM_TRK  = 128,
    parameter int unsigned META_KB  = SME_META_KB_MAX
) (
    input logic clk,
    input logic rst_n,

    // Cache side, AXI4 slave
    input  logic [SME_AXI_ID_W-1:0] s_axi_awid,
    input  logic [  SME_ADDR_W-1:0] s_axi_awaddr,
    input  logic [   SME_LEN_W-1:0] s_axi_awlen,
    input  logic [  SME_SIZE_W-1:0] s_axi_awsize,
    input  logic [ SME_BURST_W-1:0] s_axi_awburst,
    input  logic                    s_axi_awlock,
    input  logic [ SME_KEYID_W-1:0] s_axi_awuser,
    input  logic                    s_axi_awvalid,
    output logic                    s_axi_awready,
    input  logic [  SME_DATA_W-1:0] s_axi_wdata,
    input  logic [  SME_STRB_W-1:0] s_axi_wstrb,
    input  logic                    s_axi_wlast,
    input  logic                    s_axi_wuser,
    input  logic                    s_axi_wvalid,
    output logic                    s_axi_wready,
    output logic [SME_AXI_ID_W-1:0] s_axi_bid,
    output logic [  SME_RESP_W-1:0] s_axi_bresp,
    output logic                    s_axi_bvalid,
    input  logic                    s_axi_bready,
    input  logic [SME_AXI_ID_W-1:0] s_axi_arid,
    input  logic [  SME_ADDR_W-1:0] s_axi_araddr,
    input  logic [   SME_LEN_W-1:0] s_axi_arlen,
    input  logic [  SME_SIZE_W-1:0] s_axi_arsize,
    input  logic [ SME_BURST_W-1:0] s_axi_arburst,
    input  logic                    s_axi_arlock,
    input  logic [ SME_KEYID_W-1:0] s_axi_aruser,
    input  logic                    s_axi_arvalid,
    output logic                    s_axi_arready,
    output logic [SME_AXI_ID_W-1:0] s_axi_rid,
    output logic [  SME_DATA_W-1:0] s_axi_rdata,
    output logic [  SME_RESP_W-1:0] s_axi_rresp,
    output logic                    s_axi_rlast,
    output logic                    s_axi_ruser,
    output logic                    s_axi_rvalid,
    input  logic                    s_axi_rready,

    // Controller side, AXI4 master
    output logic [SME_DRAM_ID_W-1:0] m_axi_awid,
    output logic [   SME_ADDR_W-1:0] m_axi_awaddr,
    output logic [    SME_LEN_W-1:0] m_axi_awlen,
    output logic [   SME_SIZE_W-1:0] m_axi_awsize,
    output logic [  SME_BURST_W-1:0] m_axi_awburst,
    output logic                     m_axi_awvalid,
    input  logic                     m_axi_awready,
    output logic [   SME_DATA_W-1:0] m_axi_wdata,
    output logic [   SME_STRB_W-1:0] m_axi_wstrb,
    output logic                     m_axi_wlast,
    output logic                     m_axi_wuser,
    output logic                     m_axi_wvalid,
    input  logic                     m_axi_wready,
    input  logic [SME_DRAM_ID_W-1:0] m_axi_bid,
    input  logic [   SME_RESP_W-1:0] m_axi_bresp,
    input  logic                     m_axi_bvalid,
    output logic                     m_axi_bready,
    output logic [SME_DRAM_ID_W-1:0] m_axi_arid,
    output logic [   SME_ADDR_W-1:0] m_axi_araddr,
    output logic [    SME_LEN_W-1:0] m_axi_arlen,
    output logic [   SME_SIZE_W-1:0] m_axi_arsize,
    output logic [  SME_BURST_W-1:0] m_axi_arburst,
    output logic                     m_axi_arvalid,
    input  logic                     m_axi_arready,
    input  logic [SME_DRAM_ID_W-1:0] m_axi_rid,
    input  logic [   SME_DATA_W-1:0] m_axi_rdata,
    input  logic [   SME_RESP_W-1:0] m_axi_rresp,
    input  logic                     m_axi_rlast,
    input  logic                     m_axi_ruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    // Registers, APB4
    input  logic [11:0] apb_paddr,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    // Key port, write only
    input  logic                   kp_valid,
    output logic                   kp_ready,
    input  logic [            2:0] kp_cmd,
    input  logic [SME_KEYID_W-1:0] kp_keyid,
    input  logic [            1:0] kp_mode,
    input  logic [  SME_KEY_W-1:0] kp_key,
    output logic                   kp_rsp_valid,
    output logic [            2:0] kp_rsp_status,

    output logic irq
);

  // Unit connections
  sme_run_if run_bus ();
  sme_cfg_if cfg_bus ();
  sme_keyctl_if #(.NUM_KEYS(NUM_KEYS)) keyctl_bus ();
  sme_rd_req_if rd_req_bus ();
  sme_wr_req_if wr_req_bus ();
  sme_rsp_if rsp_bus ();
  sme_xts_if xts_bus ();
  sme_dram_if dram_data_bus ();
  sme_dram_if dram_mshr_bus ();
  sme_dram_if dram_evict_bus ();
  sme_dram_if dram_rekey_bus ();
  sme_keyrd_if keyrd_data_bus ();
  sme_keyrd_if keyrd_mask_bus ();
  sme_hpow_if hpow_bus ();
  sme_ghash_if ghash_trk_rd_bus ();
  sme_ghash_if ghash_trk_wr_bus ();
  sme_ghash_if ghash_meta_bus ();
  sme_ghash_if ghash_rekey_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_xts_rd_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_gcm_rd_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_rekey_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_xts_wr_bus ();
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) aes_gcm_wr_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_meta_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_tweak_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_mask_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_keys_bus ();
  sme_log_if log_in_bus ();
  sme_log_if log_trk_bus ();
  sme_log_if log_walk_bus ();
  sme_log_if log_meta_bus ();
  sme_build_if build_bus ();
  sme_keyst_if keyst_bus ();
  sme_inval_if inval_bus ();
  sme_meta_if #(.ENTRY_W($clog2(NUM_TRK))) meta_trk_bus ();
  sme_meta_if #(.ENTRY_W(SME_PAGE_LINES_LOG2)) meta_rekey_bus ();
  sme_meta_if #(.ENTRY_W(SME_TRK_IDX_W + 1)) meta_bus ();
  sme_walk_if walk_bus ();
  sme_stat_if stat_bus ();
  sme_rekey_if rekey_bus ();
  logic unpin_valid;
  sme_line_t unpin_line;
  logic rekey_page_done;

  // Slave port
  sme_axi_in #(
      .NUM_KEYS(NUM_KEYS)
  ) u_axi_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_axi_awid   (s_axi_awid),
      .s_axi_awaddr (s_axi_awaddr),
      .s_axi_awlen  (s_axi_awlen),
      .s_axi_awsize (s_axi_awsize),
      .s_axi_awburst(s_axi_awburst),
      .s_axi_awlock (s_axi_awlock),
      .s_axi_awuser (s_axi_awuser),
      .s_axi_awvalid(s_axi_awvalid),
      .s_axi_awready(s_axi_awready),
      .s_axi_wdata  (s_axi_wdata),
      .s_axi_wstrb  (s_axi_wstrb),
      .s_axi_wlast  (s_axi_wlast),
      .s_axi_wuser  (s_axi_wuser),
      .s_axi_wvalid (s_axi_wvalid),
      .s_axi_wready (s_axi_wready),
      .s_axi_bid    (s_axi_bid),
      .s_axi_bresp  (s_axi_bresp),
      .s_axi_bvalid (s_axi_bvalid),
      .s_axi_bready (s_axi_bready),
      .s_axi_arid   (s_axi_arid),
      .s_axi_araddr (s_axi_araddr),
      .s_axi_arlen  (s_axi_arlen),
      .s_axi_arsize (s_axi_arsize),
      .s_axi_arburst(s_axi_arburst),
      .s_axi_arlock (s_axi_arlock),
      .s_axi_aruser (s_axi_aruser),
      .s_axi_arvalid(s_axi_arvalid),
      .s_axi_arready(s_axi_arready),
      .s_axi_rid    (s_axi_rid),
      .s_axi_rdata  (s_axi_rdata),
      .s_axi_rresp  (s_axi_rresp),
      .s_axi_rlast  (s_axi_rlast),
      .s_axi_ruser  (s_axi_ruser),
      .s_axi_rvalid (s_axi_rvalid),
      .s_axi_rready (s_axi_rready),
      .run          (run_bus),
      .cfg          (cfg_bus),
      .keyctl       (keyctl_bus),
      .rd_req       (rd_req_bus),
      .wr_req       (wr_req_bus),
      .rsp          (rsp_bus),
      .log          (log_in_bus),
      .stat         (stat_bus)
  );

  // Line tracker
  sme_trk #(
      .NUM_KEYS     (NUM_KEYS),
      .NUM_TRK      (NUM_TRK),
      .MAC_WRITE_ACK(1'b1)
  ) u_trk (
      .clk     (clk),
      .rst_n   (rst_n),
      .run     (run_bus),
      .cfg     (cfg_bus),
      .rd_req  (rd_req_bus),
      .wr_req  (wr_req_bus),
      .rsp     (rsp_bus),
      .keyctl  (keyctl_bus),
      .xts     (xts_bus),
      .meta    (meta_trk_bus),
      .gcm_rd  (aes_gcm_rd_bus),
      .gcm_wr  (aes_gcm_wr_bus),
      .mask    (aes_mask_bus),
      .ghash_rd(ghash_trk_rd_bus),
      .ghash_wr(ghash_trk_wr_bus),
      .dram    (dram_data_bus),
      .log     (log_trk_bus),
      .rekey   (rekey_bus)
  );

  // Key table
  sme_keys #(
      .NUM_KEYS(NUM_KEYS)
  ) u_keys (
      .clk          (clk),
      .rst_n        (rst_n),
      .kp_valid     (kp_valid),
      .kp_ready     (kp_ready),
      .kp_cmd       (kp_cmd),
      .kp_keyid     (kp_keyid),
      .kp_mode      (kp_mode),
      .kp_key       (kp_key),
      .kp_rsp_valid (kp_rsp_valid),
      .kp_rsp_status(kp_rsp_status),
      .run          (run_bus),
      .cfg          (cfg_bus),
      .keyctl       (keyctl_bus),
      .keyst        (keyst_bus),
      .keyrd_data   (keyrd_data_bus),
      .keyrd_mask   (keyrd_mask_bus),
      .hpow         (hpow_bus),
      .aes          (aes_keys_bus)
  );

  // AES lanes
  sme_aes u_aes (
      .clk       (clk),
      .rst_n     (rst_n),
      .keyrd_data(keyrd_data_bus),
      .keyrd_mask(keyrd_mask_bus),
      .xts_rd    (aes_xts_rd_bus),
      .gcm_rd    (aes_gcm_rd_bus),
      .rekey     (aes_rekey_bus),
      .xts_wr    (aes_xts_wr_bus),
      .gcm_wr    (aes_gcm_wr_bus),
      .meta      (aes_meta_bus),
      .tweak     (aes_tweak_bus),
      .mask      (aes_mask_bus),
      .keys      (aes_keys_bus)
  );

  // XTS tweaks and whitening
  sme_xts u_xts (
      .clk   (clk),
      .rst_n (rst_n),
      .trk   (xts_bus),
      .aes_rd(aes_xts_rd_bus),
      .aes_wr(aes_xts_wr_bus),
      .aes_tw(aes_tweak_bus)
  );

  // GHASH and tag compare
  sme_ghash u_ghash (
      .clk   (clk),
      .rst_n (rst_n),
      .trk_rd(ghash_trk_rd_bus),
      .trk_wr(ghash_trk_wr_bus),
      .meta  (ghash_meta_bus),
      .rekey (ghash_rekey_bus),
      .hpow  (hpow_bus)
  );

  // Master port
  sme_axi_out u_axi_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .run          (run_bus),
      .cfg          (cfg_bus),
      .data         (dram_data_bus),
      .mshr         (dram_mshr_bus),
      .evict        (dram_evict_bus),
      .rekey        (dram_rekey_bus)
  );

  // Registers
  sme_csr u_csr (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .run        (run_bus),
      .cfg        (cfg_bus),
      .build      (build_bus),
      .keyst      (keyst_bus),
      .log_in     (log_in_bus),
      .log_trk    (log_trk_bus),
      .log_meta   (log_meta_bus),
      .stat       (stat_bus)
  );

  // Page re-encryption and region build
  sme_rekey #(
      .NUM_KEYS     (NUM_KEYS),
      .MAC_WRITE_ACK(1'b1)
  ) u_rekey (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .build      (build_bus),
      .inval      (inval_bus),
      .keyctl     (keyctl_bus),
      .trk        (rekey_bus),
      .meta       (meta_rekey_bus),
      .aes        (aes_rekey_bus),
      .ghash      (ghash_rekey_bus),
      .dram       (dram_rekey_bus),
      .log_in     (log_walk_bus),
      .log        (log_meta_bus),
      .unpin_valid(unpin_valid),
      .unpin_line (unpin_line),
      .page_done  (rekey_page_done)
  );

  // Metadata requests of the tracker and the rekey unit
  sme_mcache_port u_meta_port (
      .clk  (clk),
      .rst_n(rst_n),
      .trk  (meta_trk_bus),
      .rekey(meta_rekey_bus),
      .cache(meta_bus)
  );

  // Metadata cache
  sme_mcache #(
      .META_KB(META_KB)
  ) u_mcache (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg_bus),
      .run        (run_bus),
      .meta       (meta_bus),
      .inval      (inval_bus),
      .dram       (dram_mshr_bus),
      .walk       (walk_bus),
      .stat       (stat_bus),
      .keyctl     (keyctl_bus),
      .pin_enable (1'b1),
      .unpin_valid(unpin_valid),
      .unpin_line (unpin_line)
  );

  // Tree walks
  sme_walk u_walk (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus),
      .run  (run_bus),
      .walk (walk_bus),
      .dram (dram_evict_bus),
      .aes  (aes_meta_bus),
      .ghash(ghash_meta_bus),
      .log  (log_walk_bus)
  );

  // Re-encryption count
  assign stat_bus.rekey_done = rekey_page_done;

endmodule
