// AXI4 master towards the memory controller. Four clients (the tracker and the metadata
// classes) share one AR queue and one AW+W queue through arbiters, and every access is a
// single 64-byte beat whose ID names the class and the client's own index. A read holds one
// of the read slots from its AR handshake to its R handshake, data reads are also counted
// from their grant so that metadata always finds slots while metadata reads can happen, and
// R and B are registered and routed by class.
module sme_axi_out
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Controller side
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
    // Every read is a single beat, so RLAST carries nothing we need
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     m_axi_rlast,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                     m_axi_ruser,
    input  logic                     m_axi_rvalid,
    output logic                     m_axi_rready,

    sme_run_if.dst   run,
    sme_cfg_if.dst   cfg,
    sme_dram_if.port data,
    sme_dram_if.port mshr,
    sme_dram_if.port evict,
    sme_dram_if.port rekey
);

  localparam int unsigned CLIENTS = 4;
  localparam int unsigned QUEUE_DEPTH = 2;
  localparam int unsigned QUEUE_CNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned READS_W = $clog2(SME_DRAM_READS + 1);
  localparam int unsigned DATA_READS = SME_DRAM_READS - SME_DRAM_READS_META;
  localparam int unsigned ADDR_ENTRY_W = SME_DRAM_ID_W + SME_LINE_W;
  localparam int unsigned DATA_ENTRY_W = SME_DATA_W + SME_STRB_W + 1;
  localparam logic [SME_SIZE_W-1:0] LINE_SIZE = SME_SIZE_W'(SME_LINE_OFS_W);

  // Clients as arrays, index = DRAM class
  logic          [     CLIENTS-1:0] ar_valid;
  logic          [     CLIENTS-1:0] ar_grant;
  logic          [     CLIENTS-1:0] ar_request;
  sme_dram_idx_t                    ar_idx        [CLIENTS];
  sme_line_t                        ar_line       [CLIENTS];
  logic          [     CLIENTS-1:0] w_valid;
  logic          [     CLIENTS-1:0] w_grant;
  sme_dram_idx_t                    w_idx         [CLIENTS];
  sme_line_t                        w_line        [CLIENTS];
  sme_data_t                        w_data        [CLIENTS];
  sme_strb_t                        w_strb        [CLIENTS];
  logic          [     CLIENTS-1:0] w_poison;

  // Read slots
  logic          [     READS_W-1:0] reads_total;
  logic          [     READS_W-1:0] reads_total_d;
  logic          [     READS_W-1:0] reads_data;
  logic                             slot_free;
  logic                             data_free;
  logic                             r_take;
  logic                             r_take_data;

  // Queues
  logic                             ar_push;
  logic                             ar_space;
  logic          [ADDR_ENTRY_W-1:0] ar_push_entry;
  logic          [ADDR_ENTRY_W-1:0] ar_head;
  logic                             ar_pending;
  logic                             w_push;
  logic                             aw_space;
  logic                             wd_space;
  logic          [ADDR_ENTRY_W-1:0] aw_push_entry;
  logic          [ADDR_ENTRY_W-1:0] aw_head;
  logic                             aw_pending;
  logic          [DATA_ENTRY_W-1:0] wd_push_entry;
  logic          [DATA_ENTRY_W-1:0] wd_head;
  logic                             wd_pending;
  logic          [ QUEUE_CNT_W-1:0] aw_count;
  logic          [ QUEUE_CNT_W-1:0] wd_count;
  logic                             ar_pop;
  logic                             aw_pop;
  logic                             wd_pop;

  // Responses
  logic                             r_valid_q;
  sme_dram_id_t                     r_id_q;
  sme_data_t                        r_data_q;
  sme_resp_e                        r_resp_q;
  logic                             r_poison_q;
  logic                             b_valid_q;
  sme_dram_id_t                     b_id_q;
  sme_resp_e                        b_resp_q;
  sme_dclass_e                      r_class;
  sme_dclass_e                      b_class;

  // Client unpacking
  assign ar_valid = {rekey.ar_valid, evict.ar_valid, mshr.ar_valid, data.ar_valid};
  assign ar_idx = '{data.ar_idx, mshr.ar_idx, evict.ar_idx, rekey.ar_idx};
  assign ar_line = '{data.ar_line, mshr.ar_line, evict.ar_line, rekey.ar_line};
  assign w_valid = {rekey.w_valid, evict.w_valid, mshr.w_valid, data.w_valid};
  assign w_idx = '{data.w_idx, mshr.w_idx, evict.w_idx, rekey.w_idx};
  assign w_line = '{data.w_line, mshr.w_line, evict.w_line, rekey.w_line};
  assign w_data = '{data.w_data, mshr.w_data, evict.w_data, rekey.w_data};
  assign w_strb = '{data.w_strb, mshr.w_strb, evict.w_strb, rekey.w_strb};
  assign w_poison = {rekey.w_poison, evict.w_poison, mshr.w_poison, data.w_poison};

  assign data.ar_ready = ar_grant[SME_DCLASS_DATA];
  assign mshr.ar_ready = ar_grant[SME_DCLASS_MSHR];
  assign evict.ar_ready = ar_grant[SME_DCLASS_EVICT];
  assign rekey.ar_ready = ar_grant[SME_DCLASS_REKEY];
  assign data.w_ready = w_grant[SME_DCLASS_DATA];
  assign mshr.w_ready = w_grant[SME_DCLASS_MSHR];
  assign evict.w_ready = w_grant[SME_DCLASS_EVICT];
  assign rekey.w_ready = w_grant[SME_DCLASS_REKEY];

  // Read slots. A read holds a slot only from its AR handshake to its R handshake, and a
  // granted read waits in the AR queue while every slot is taken. The free flag is a flop,
  // so a slot given back by an R is taken again by an AR in the next clock at the earliest.
  // Using it in the R's own clock would need a path from RVALID to ARVALID, which AXI
  // forbids.
  assign reads_total_d = reads_total + READS_W'(ar_pop) - READS_W'(r_take);
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_take_data = r_take
      && (m_axi_rid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == SME_DRAM_CLASS_W'(SME_DCLASS_DATA));

  // Data share. While metadata reads can happen, data reads are counted from their grant and
  // stay below the share, so at most 88 data reads are queued or outstanding and metadata
  // always finds 8 slots. Data reads above the share when meta_reads rises finish normally,
  // and no new one is granted until data is below the share again.
  assign data_free = !cfg.cfg.meta_reads || (reads_data < READS_W'(DATA_READS));

  always_comb begin
    ar_request = ar_valid;
    ar_request[SME_DCLASS_DATA] = ar_valid[SME_DCLASS_DATA] && data_free;
  end

  assign r_class = sme_dclass_e'(r_id_q[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W]);
  assign b_class = sme_dclass_e'(b_id_q[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reads_total <= '0;
      reads_data  <= '0;
      slot_free   <= 1'b1;
    end else begin
      reads_total <= reads_total_d;
      reads_data  <= reads_data + READS_W'(ar_grant[SME_DCLASS_DATA]) - READS_W'(r_take_data);
      slot_free   <= (reads_total_d < READS_W'(SME_DRAM_READS));
    end
  end

  // Read address
  sme_axi_out_arb #(
      .CLIENTS(CLIENTS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (run.run && ar_space),
      .request(ar_request),
      .grant  (ar_grant)
  );

  always_comb begin
    ar_push_entry = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (ar_grant[client]) begin
        ar_push_entry = {SME_DRAM_CLASS_W'(client), ar_idx[client], ar_line[client]};
      end
    end
  end

  assign ar_push = (ar_grant != '0);

  sme_fifo #(
      .WIDTH(ADDR_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_space),
      .in_data  (ar_push_entry),
      .out_valid(ar_pending),
      .out_ready(ar_pop),
      .out_data (ar_head),
      // The AR queue's own room bounds the grants
      /* verilator lint_off PINCONNECTEMPTY */
      .count    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // Valids and readys are masked in reset because the first reset edge has not yet
  // cleared the queues behind them. ARVALID waits for a free slot, and once it is up it
  // stays up until accepted, because only an AR handshake takes a slot.
  assign m_axi_arvalid = rst_n && ar_pending && slot_free;
  assign ar_pop        = m_axi_arvalid && m_axi_arready;
  assign m_axi_arid    = ar_head[ADDR_ENTRY_W-1-:SME_DRAM_ID_W];
  assign m_axi_araddr  = {ar_head[SME_LINE_W-1:0], SME_LINE_OFS_W'(0)};
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = LINE_SIZE;
  assign m_axi_arburst = SME_BURST_INCR;

  // Write address and data, pushed together so that W stays in AW order
  sme_axi_out_arb #(
      .CLIENTS(CLIENTS)
  ) u_w_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (run.run && aw_space && wd_space),
      .request(w_valid),
      .grant  (w_grant)
  );

  always_comb begin
    aw_push_entry = '0;
    wd_push_entry = '0;
    for (int client = 0; client < CLIENTS; client++) begin
      if (w_grant[client]) begin
        aw_push_entry = {SME_DRAM_CLASS_W'(client), w_idx[client], w_line[client]};
        wd_push_entry = {w_poison[client], w_strb[client], w_data[client]};
      end
    end
  end

  assign w_push = (w_grant != '0);

  sme_fifo #(
      .WIDTH(ADDR_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (aw_space),
      .in_data  (aw_push_entry),
      .out_valid(aw_pending),
      .out_ready(aw_pop),
      .out_data (aw_head),
      .count    (aw_count)
  );

  sme_fifo #(
      .WIDTH(DATA_ENTRY_W),
      .DEPTH(QUEUE_DEPTH)
  ) u_wd_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_push),
      .in_ready (wd_space),
      .in_data  (wd_push_entry),
      .out_valid(wd_pending),
      .out_ready(wd_pop),
      .out_data (wd_head),
      .count    (wd_count)
  );

  assign m_axi_awvalid = rst_n && aw_pending;
  assign aw_pop        = m_axi_awvalid && m_axi_awready;
  assign m_axi_awid    = aw_head[ADDR_ENTRY_W-1-:SME_DRAM_ID_W];
  assign m_axi_awaddr  = {aw_head[SME_LINE_W-1:0], SME_LINE_OFS_W'(0)};
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = LINE_SIZE;
  assign m_axi_awburst = SME_BURST_INCR;

  // A W beat is shown only once its AW is shown or accepted, so the controller never
  // sees data ahead of its address. The queues fill together, so a W head whose AW is
  // still queued behind the AW head means wd_count < aw_count.
  assign m_axi_wvalid  = rst_n && wd_pending && (wd_count >= aw_count);
  assign wd_pop        = m_axi_wvalid && m_axi_wready;
  assign m_axi_wdata   = wd_head[SME_DATA_W-1:0];
  assign m_axi_wstrb   = wd_head[SME_DATA_W+:SME_STRB_W];
  assign m_axi_wuser   = wd_head[DATA_ENTRY_W-1];
  assign m_axi_wlast   = 1'b1;

  // Responses, registered and routed by class
  assign m_axi_rready  = rst_n && run.run;
  assign m_axi_bready  = rst_n && run.run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
      b_valid_q <= 1'b0;
    end else begin
      r_valid_q <= r_take;
      b_valid_q <= m_axi_bvalid && m_axi_bready;
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_id_q     <= m_axi_rid;
      r_data_q   <= m_axi_rdata;
      r_resp_q   <= sme_resp_e'(m_axi_rresp);
      r_poison_q <= m_axi_ruser;
    end
    if (m_axi_bvalid && m_axi_bready) begin
      b_id_q   <= m_axi_bid;
      b_resp_q <= sme_resp_e'(m_axi_bresp);
    end
  end

  assign data.r_valid = r_valid_q && (r_class == SME_DCLASS_DATA);
  assign mshr.r_valid = r_valid_q && (r_class == SME_DCLASS_MSHR);
  assign evict.r_valid = r_valid_q && (r_class == SME_DCLASS_EVICT);
  assign rekey.r_valid = r_valid_q && (r_class == SME_DCLASS_REKEY);
  assign data.b_valid = b_valid_q && (b_class == SME_DCLASS_DATA);
  assign mshr.b_valid = b_valid_q && (b_class == SME_DCLASS_MSHR);
  assign evict.b_valid = b_valid_q && (b_class == SME_DCLASS_EVICT);
  assign rekey.b_valid = b_valid_q && (b_class == SME_DCLASS_REKEY);

  assign data.r_idx    = r_id_q[SME_DRAM_IDX_W-1:0];
  assign mshr.r_idx    = r_id_q[SME_DRAM_IDX_W-1:0];
  assign evict.r_idx   = r_id_q[SME_DRAM_IDX_W-1:0];
  assign rekey.r_idx   = r_id_q[SME_DRAM_IDX_W-1:0];
  assign data.r_data   = r_data_q;
  assign mshr.r_data   = r_data_q;
  assign evict.r_data  = r_data_q;
  assign rekey.r_data  = r_data_q;
  assign data.r_resp   = r_resp_q;
  assign mshr.r_resp   = r_resp_q;
  assign evict.r_resp  = r_resp_q;
  assign rekey.r_resp  = r_resp_q;
  assign data.r_poison = r_poison_q;
  assign mshr.r_poison = r_poison_q;
  assign evict.r_poison = r_poison_q;
  assign rekey.r_poison = r_poison_q;
  assign data.b_idx    = b_id_q[SME_DRAM_IDX_W-1:0];
  assign mshr.b_idx    = b_id_q[SME_DRAM_IDX_W-1:0];
  assign evict.b_idx   = b_id_q[SME_DRAM_IDX_W-1:0];
  assign rekey.b_idx   = b_id_q[SME_DRAM_IDX_W-1:0];
  assign data.b_resp   = b_resp_q;
  assign mshr.b_resp   = b_resp_q;
  assign evict.b_resp  = b_resp_q;
  assign rekey.b_resp  = b_resp_q;

endmodule
