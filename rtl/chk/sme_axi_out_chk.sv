// Assertions bound into sme_axi_out
module sme_axi_out_chk
  import sme_pkg::*;
#(
    parameter int unsigned DATA_WAIT_MAX = 3
) (
    input logic clk,
    input logic rst_n,

    input logic [SME_DRAM_ID_W-1:0] m_axi_awid,
    input logic [   SME_ADDR_W-1:0] m_axi_awaddr,
    input logic [    SME_LEN_W-1:0] m_axi_awlen,
    input logic [   SME_SIZE_W-1:0] m_axi_awsize,
    input logic [  SME_BURST_W-1:0] m_axi_awburst,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [   SME_DATA_W-1:0] m_axi_wdata,
    input logic [   SME_STRB_W-1:0] m_axi_wstrb,
    input logic                     m_axi_wlast,
    input logic                     m_axi_wuser,
    input logic                     m_axi_wvalid,
    input logic                     m_axi_wready,
    input logic [SME_DRAM_ID_W-1:0] m_axi_bid,
    input logic [   SME_RESP_W-1:0] m_axi_bresp,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic [SME_DRAM_ID_W-1:0] m_axi_arid,
    input logic [   SME_ADDR_W-1:0] m_axi_araddr,
    input logic [    SME_LEN_W-1:0] m_axi_arlen,
    input logic [   SME_SIZE_W-1:0] m_axi_arsize,
    input logic [  SME_BURST_W-1:0] m_axi_arburst,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [SME_DRAM_ID_W-1:0] m_axi_rid,
    input logic [   SME_DATA_W-1:0] m_axi_rdata,
    input logic [   SME_RESP_W-1:0] m_axi_rresp,
    input logic                     m_axi_rlast,
    input logic                     m_axi_ruser,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,

    // Clients by class, bit 0 is data
    input logic [3:0] ar_valid,
    input logic [3:0] ar_request,
    input logic [3:0] ar_grant,
    input logic [3:0] w_request,
    input logic [3:0] w_grant,
    input logic [3:0] r_valid,
    input logic [3:0] b_valid,

    sme_run_if.dst   run,
    sme_cfg_if.dst   cfg,
    sme_dram_if.port data
);

  localparam int unsigned CLIENTS = 4;
  localparam int unsigned DATA_READS = SME_DRAM_READS - SME_DRAM_READS_META;
  localparam int unsigned COUNT_W = 16;
  localparam int unsigned AR_QUEUE_DEPTH = 2;
  localparam logic [SME_SIZE_W-1:0] LINE_SIZE = SME_SIZE_W'(SME_LINE_OFS_W);

  logic                              ar_fire;
  logic                              aw_fire;
  logic                              w_fire;
  logic                              r_fire;
  logic                              b_fire;
  logic                              r_fire_data;
  logic                              ar_fire_data;
  logic signed [        COUNT_W-1:0] aw_lead;
  logic        [        COUNT_W-1:0] reads_total;
  logic        [        COUNT_W-1:0] reads_data;
  logic        [        COUNT_W-1:0] slots_total;
  logic        [        COUNT_W-1:0] slots_data;
  logic        [COUNT_W*CLIENTS-1:0] ar_losses;
  logic        [COUNT_W*CLIENTS-1:0] w_losses;

  assign ar_fire = m_axi_arvalid && m_axi_arready;
  assign aw_fire = m_axi_awvalid && m_axi_awready;
  assign w_fire = m_axi_wvalid && m_axi_wready;
  assign r_fire = m_axi_rvalid && m_axi_rready;
  assign b_fire = m_axi_bvalid && m_axi_bready;
  assign ar_fire_data = ar_fire && (m_axi_arid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == 2'(SME_DCLASS_DATA));
  assign r_fire_data  = r_fire && (m_axi_rid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == 2'(SME_DCLASS_DATA));

  // Outstanding reads as the controller sees them, and W against AW
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_lead     <= '0;
      reads_total <= '0;
      reads_data  <= '0;
    end else begin
      aw_lead     <= aw_lead + COUNT_W'(aw_fire) - COUNT_W'(w_fire);
      reads_total <= reads_total + COUNT_W'(ar_fire) - COUNT_W'(r_fire);
      reads_data  <= reads_data + COUNT_W'(ar_fire_data) - COUNT_W'(r_fire_data);
    end
  end

  // Reads from grant to R handshake
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slots_total <= '0;
      slots_data  <= '0;
    end else begin
      slots_total <= slots_total + COUNT_W'(ar_grant != '0) - COUNT_W'(r_fire);
      slots_data  <= slots_data + COUNT_W'(ar_grant[0]) - COUNT_W'(r_fire_data);
    end
  end

  // Grants lost in a row while requesting
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_losses <= '0;
      w_losses  <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        if (!ar_request[client] || ar_grant[client]) begin
          ar_losses[client*COUNT_W+:COUNT_W] <= '0;
        end else if (ar_grant != '0) begin
          ar_losses[client*COUNT_W+:COUNT_W] <= ar_losses[client*COUNT_W+:COUNT_W] + 1'b1;
        end
        if (!w_request[client] || w_grant[client]) begin
          w_losses[client*COUNT_W+:COUNT_W] <= '0;
        end else if (w_grant != '0) begin
          w_losses[client*COUNT_W+:COUNT_W] <= w_losses[client*COUNT_W+:COUNT_W] + 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  a_reset_quiet :
  assert property (!rst_n |-> !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid
      && !m_axi_rready && !m_axi_bready);

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
      {m_axi_arvalid, m_axi_awvalid, m_axi_wvalid, m_axi_rready, m_axi_bready, ar_grant, w_grant}
  ));

  // AXI master rules
  a_ar_stable :
  assert property (m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_arid
  ) && $stable(
      m_axi_araddr
  ));
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awid
  ) && $stable(
      m_axi_awaddr
  ));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wstrb
  ) && $stable(
      m_axi_wuser
  ));
  a_ar_shape :
  assert property (m_axi_arvalid |-> m_axi_arlen == '0 && m_axi_arsize == LINE_SIZE
      && m_axi_arburst == SME_BURST_INCR && m_axi_araddr[SME_LINE_OFS_W-1:0] == '0);
  a_aw_shape :
  assert property (m_axi_awvalid |-> m_axi_awlen == '0 && m_axi_awsize == LINE_SIZE
      && m_axi_awburst == SME_BURST_INCR && m_axi_awaddr[SME_LINE_OFS_W-1:0] == '0);
  a_w_last :
  assert property (m_axi_wvalid |-> m_axi_wlast);
  a_w_after_aw :
  assert property (m_axi_wvalid |-> (aw_lead > 0) || ((aw_lead == 0) && m_axi_awvalid));

  // Read slots. Only a data read is ever refused, for its share while metadata reads can
  // happen. The AR queue holds at most two granted reads that wait for a slot.
  a_reads_total :
  assert property (reads_total <= COUNT_W'(SME_DRAM_READS));
  a_ar_slot :
  assert property (m_axi_arvalid |-> reads_total < COUNT_W'(SME_DRAM_READS));
  a_slots_total :
  assert property (slots_total <= COUNT_W'(SME_DRAM_READS + AR_QUEUE_DEPTH));
  a_data_share :
  assert property (ar_grant[0] && cfg.cfg.meta_reads |-> slots_data < COUNT_W'(DATA_READS));
  a_data_refused :
  assert property (ar_valid[0] && !ar_request[0] |->
                   cfg.cfg.meta_reads && (slots_data >= COUNT_W'(DATA_READS)));
  for (genvar client = 1; client < CLIENTS; client++) begin : g_meta_refused
    a_meta_refused :
    assert property (ar_valid[client] |-> ar_request[client]);
  end
  c_data_above_share :
  cover property (cfg.cfg.meta_reads && (slots_data > COUNT_W'(DATA_READS)));
  c_data_full :
  cover property (!cfg.cfg.meta_reads && (reads_data == COUNT_W'(SME_DRAM_READS)));
  c_slot_reuse :
  cover property ((reads_total == COUNT_W'(SME_DRAM_READS)) && r_fire ##1 ar_fire);

  // Controller side, single beats and no response without a request
  a_r_single :
  assert property (m_axi_rvalid |-> m_axi_rlast);
  a_r_expected :
  assert property (r_fire |-> reads_total != '0);
  a_r_data_expected :
  assert property (r_fire_data |-> reads_data != '0);

  // Run
  a_rready_run :
  assert property (m_axi_rready == run.run && m_axi_bready == run.run);
  a_no_grant_stopped :
  assert property (!run.run |-> ar_grant == '0 && w_grant == '0);

  // Arbitration
  a_ar_onehot :
  assert property ($onehot0(ar_grant) && ((ar_grant & ~ar_request) == '0));
  a_w_onehot :
  assert property ($onehot0(w_grant) && ((w_grant & ~w_request) == '0));
  a_ar_data_wait :
  assert property (ar_losses[0+:COUNT_W] <= COUNT_W'(DATA_WAIT_MAX));
  a_w_data_wait :
  assert property (w_losses[0+:COUNT_W] <= COUNT_W'(DATA_WAIT_MAX));
  for (genvar client = 1; client < CLIENTS; client++) begin : g_meta_wait
    a_ar_meta_wait :
    assert property (ar_losses[client*COUNT_W+:COUNT_W] <= COUNT_W'(CLIENTS));
    a_w_meta_wait :
    assert property (w_losses[client*COUNT_W+:COUNT_W] <= COUNT_W'(CLIENTS));
  end

  // Response routing, one cycle after the handshake
  a_r_route :
  assert property (r_fire |=> r_valid == (4'b1 << $past(
      m_axi_rid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W]
  )) && data.r_idx == $past(
      m_axi_rid[SME_DRAM_IDX_W-1:0]
  ) && data.r_data == $past(
      m_axi_rdata
  ) && data.r_resp == $past(
      m_axi_rresp
  ) && data.r_poison == $past(
      m_axi_ruser
  ));
  a_r_quiet :
  assert property (!r_fire |=> r_valid == '0);
  a_b_route :
  assert property (b_fire |=> b_valid == (4'b1 << $past(
      m_axi_bid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W]
  )) && data.b_idx == $past(
      m_axi_bid[SME_DRAM_IDX_W-1:0]
  ) && data.b_resp == $past(
      m_axi_bresp
  ));
  a_b_quiet :
  assert property (!b_fire |=> b_valid == '0);

endmodule

bind sme_axi_out sme_axi_out_chk u_axi_out_chk (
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
    .ar_valid     (ar_valid),
    .ar_request   (ar_request),
    .ar_grant     (ar_grant),
    .w_request    (w_valid),
    .w_grant      (w_grant),
    .r_valid      ({rekey.r_valid, evict.r_valid, mshr.r_valid, data.r_valid}),
    .b_valid      ({rekey.b_valid, evict.b_valid, mshr.b_valid, data.b_valid}),
    .run          (run),
    .cfg          (cfg),
    .data         (data)
);
