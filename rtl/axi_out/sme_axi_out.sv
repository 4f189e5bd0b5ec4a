// AXI4 master towards the memory controller. Four clients (the tracker and the metadata
// classes) come in through skid buffers whose readies are flops, and an arbiter per direction
// loads the AR register or the AW and W registers that drive the controller. Every access is a
// single 64-byte beat whose ID names the class and the client's own index. A read holds one of
// the read slots from its grant to its R handshake, data reads stay below their share so that
// metadata always finds slots, and R and B are registered and routed by class.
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
  localparam int unsigned READS_W = $clog2(SME_DRAM_READS + 1);
  localparam int unsigned DATA_READS = SME_DRAM_READS - SME_DRAM_READS_META;
  localparam int unsigned AR_ENTRY_W = SME_DRAM_IDX_W + SME_LINE_W;
  localparam int unsigned W_ENTRY_W = SME_DRAM_IDX_W + SME_LINE_W + SME_DATA_W + SME_STRB_W + 1;
  localparam logic [SME_SIZE_W-1:0] LINE_SIZE = SME_SIZE_W'(SME_LINE_OFS_W);

  // Clients as arrays, index = DRAM class
  logic          [   CLIENTS-1:0] ar_in_valid;
  logic          [   CLIENTS-1:0] ar_in_ready;
  logic          [AR_ENTRY_W-1:0] ar_in         [CLIENTS];
  logic          [   CLIENTS-1:0] ar_valid;
  logic          [   CLIENTS-1:0] ar_request;
  logic          [   CLIENTS-1:0] ar_grant;
  logic          [AR_ENTRY_W-1:0] ar_entry      [CLIENTS];
  logic          [   CLIENTS-1:0] w_in_valid;
  logic          [   CLIENTS-1:0] w_in_ready;
  logic          [ W_ENTRY_W-1:0] w_in          [CLIENTS];
  logic          [   CLIENTS-1:0] w_valid;
  logic          [   CLIENTS-1:0] w_grant;
  logic          [ W_ENTRY_W-1:0] w_entry       [CLIENTS];

  // Read slots
  logic          [   READS_W-1:0] reads_total;
  logic          [   READS_W-1:0] reads_total_d;
  logic          [   READS_W-1:0] reads_data;
  logic                           slot_free;
  logic                           data_free;
  logic                           r_take;
  logic                           r_take_data;
  logic                           b_take;

  // Channel registers towards the controller
  logic                           ar_room;
  logic                           ar_load;
  logic                           ar_valid_q;
  sme_dram_id_t                   ar_id_q;
  sme_line_t                      ar_line_q;
  logic                           aw_room;
  logic                           w_room;
  logic                           w_load;
  logic                           aw_valid_q;
  sme_dram_id_t                   aw_id_q;
  sme_line_t                      aw_line_q;
  logic                           w_valid_q;
  sme_data_t                      w_data_q;
  sme_strb_t                      w_strb_q;
  logic                           w_poison_q;
  logic                           resp_ready_q;

  // Responses
  logic          [   CLIENTS-1:0] r_valid_q;
  sme_dram_idx_t                  r_idx_q;
  sme_data_t                      r_data_q;
  sme_resp_e                      r_resp_q;
  logic                           r_poison_q;
  logic          [   CLIENTS-1:0] b_valid_q;
  sme_dram_idx_t                  b_idx_q;
  sme_resp_e                      b_resp_q;

  // Client unpacking
  assign ar_in_valid = {rekey.ar_valid, evict.ar_valid, mshr.ar_valid, data.ar_valid};
  assign ar_in = '{
          {data.ar_idx, data.ar_line},
          {mshr.ar_idx, mshr.ar_line},
          {evict.ar_idx, evict.ar_line},
          {rekey.ar_idx, rekey.ar_line}
      };
  assign w_in_valid = {rekey.w_valid, evict.w_valid, mshr.w_valid, data.w_valid};
  assign w_in = '{
          {data.w_poison, data.w_strb, data.w_data, data.w_idx, data.w_line},
          {mshr.w_poison, mshr.w_strb, mshr.w_data, mshr.w_idx, mshr.w_line},
          {evict.w_poison, evict.w_strb, evict.w_data, evict.w_idx, evict.w_line},
          {rekey.w_poison, rekey.w_strb, rekey.w_data, rekey.w_idx, rekey.w_line}
      };

  // Client readies come from the skid buffers' flops, masked in reset like the valids below
  assign data.ar_ready = rst_n && ar_in_ready[SME_DCLASS_DATA];
  assign mshr.ar_ready = rst_n && ar_in_ready[SME_DCLASS_MSHR];
  assign evict.ar_ready = rst_n && ar_in_ready[SME_DCLASS_EVICT];
  assign rekey.ar_ready = rst_n && ar_in_ready[SME_DCLASS_REKEY];
  assign data.w_ready = rst_n && w_in_ready[SME_DCLASS_DATA];
  assign mshr.w_ready = rst_n && w_in_ready[SME_DCLASS_MSHR];
  assign evict.w_ready = rst_n && w_in_ready[SME_DCLASS_EVICT];
  assign rekey.w_ready = rst_n && w_in_ready[SME_DCLASS_REKEY];

  // Client skid buffers
  for (genvar client = 0; client < CLIENTS; client++) begin : g_client
    sme_skid #(
        .WIDTH(AR_ENTRY_W)
    ) u_ar_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (run.run),
        .in_valid (ar_in_valid[client]),
        .in_ready (ar_in_ready[client]),
        .in_data  (ar_in[client]),
        .out_valid(ar_valid[client]),
        .out_ready(ar_grant[client]),
        .out_data (ar_entry[client])
    );

    sme_skid #(
        .WIDTH(W_ENTRY_W)
    ) u_w_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .enable   (run.run),
        .in_valid (w_in_valid[client]),
        .in_ready (w_in_ready[client]),
        .in_data  (w_in[client]),
        .out_valid(w_valid[client]),
        .out_ready(w_grant[client]),
        .out_data (w_entry[client])
    );
  end

  // Read slots. A read holds a slot from its grant into the AR register to its R
  // handshake. The free flag is a flop, and a slot given back by an R in this clock may be
  // granted again at once, so a slot turns over in the DRAM latency plus one clock, as when
  // slots were counted from the AR handshake. The R reaches ARVALID only through the AR
  // register, because AXI forbids a path from RVALID to ARVALID.
  assign r_take = m_axi_rvalid && m_axi_rready;
  assign r_take_data = r_take
      && (m_axi_rid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == SME_DRAM_CLASS_W'(SME_DCLASS_DATA));
  assign reads_total_d = reads_total + READS_W'(ar_load) - READS_W'(r_take);

  // Data share. While metadata reads can happen, data reads are counted from their grant and
  // stay below the share, so at most 88 data reads are outstanding or waiting for ARREADY
  // and metadata always finds 8 slots. Data reads above the share when meta_reads rises
  // finish normally, and no new one is granted until data is below the share again.
  assign data_free = !cfg.cfg.meta_reads || (reads_data < READS_W'(DATA_READS));

  always_comb begin
    ar_request = ar_valid;
    ar_request[SME_DCLASS_DATA] = ar_valid[SME_DCLASS_DATA] && data_free;
  end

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
  assign ar_room = !ar_valid_q || m_axi_arready;

  sme_axi_out_arb #(
      .CLIENTS(CLIENTS)
  ) u_ar_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (ar_room && (slot_free || r_take)),
      .request(ar_request),
      .grant  (ar_grant)
  );

  assign ar_load = (ar_grant != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_room) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (ar_grant[client]) begin
        ar_id_q   <= {SME_DRAM_CLASS_W'(client), ar_entry[client][SME_LINE_W+:SME_DRAM_IDX_W]};
        ar_line_q <= ar_entry[client][SME_LINE_W-1:0];
      end
    end
  end

  // Valids and readies are masked in reset because the first reset edge has not yet
  // cleared the flops behind them
  assign m_axi_arvalid = rst_n && ar_valid_q;
  assign m_axi_arid    = ar_id_q;
  assign m_axi_araddr  = {ar_line_q, SME_LINE_OFS_W'(0)};
  assign m_axi_arlen   = '0;
  assign m_axi_arsize  = LINE_SIZE;
  assign m_axi_arburst = SME_BURST_INCR;

  // Write address and data. Both registers load together from one grant, so a W beat is
  // never shown ahead of its AW.
  assign aw_room = !aw_valid_q || m_axi_awready;
  assign w_room  = !w_valid_q || m_axi_wready;

  sme_axi_out_arb #(
      .CLIENTS(CLIENTS)
  ) u_w_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (aw_room && w_room),
      .request(w_valid),
      .grant  (w_grant)
  );

  assign w_load = (w_grant != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      w_valid_q  <= 1'b0;
    end else begin
      if (aw_room) begin
        aw_valid_q <= w_load;
      end
      if (w_room) begin
        w_valid_q <= w_load;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int client = 0; client < CLIENTS; client++) begin
      if (w_grant[client]) begin
        aw_id_q    <= {SME_DRAM_CLASS_W'(client), w_entry[client][SME_LINE_W+:SME_DRAM_IDX_W]};
        aw_line_q  <= w_entry[client][SME_LINE_W-1:0];
        w_data_q   <= w_entry[client][SME_LINE_W+SME_DRAM_IDX_W+:SME_DATA_W];
        w_strb_q   <= w_entry[client][SME_LINE_W+SME_DRAM_IDX_W+SME_DATA_W+:SME_STRB_W];
        w_poison_q <= w_entry[client][W_ENTRY_W-1];
      end
    end
  end

  assign m_axi_awvalid = rst_n && aw_valid_q;
  assign m_axi_awid    = aw_id_q;
  assign m_axi_awaddr  = {aw_line_q, SME_LINE_OFS_W'(0)};
  assign m_axi_awlen   = '0;
  assign m_axi_awsize  = LINE_SIZE;
  assign m_axi_awburst = SME_BURST_INCR;

  assign m_axi_wvalid  = rst_n && w_valid_q;
  assign m_axi_wdata   = w_data_q;
  assign m_axi_wstrb   = w_strb_q;
  assign m_axi_wuser   = w_poison_q;
  assign m_axi_wlast   = 1'b1;

  // Responses, registered and routed by class. RREADY and BREADY follow run a clock late.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      resp_ready_q <= 1'b0;
    end else begin
      resp_ready_q <= run.run;
    end
  end

  assign m_axi_rready = rst_n && resp_ready_q;
  assign m_axi_bready = rst_n && resp_ready_q;
  assign b_take = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= '0;
      b_valid_q <= '0;
    end else begin
      for (int client = 0; client < CLIENTS; client++) begin
        r_valid_q[client] <= r_take
            && (m_axi_rid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == SME_DRAM_CLASS_W'(client));
        b_valid_q[client] <= b_take
            && (m_axi_bid[SME_DRAM_ID_W-1-:SME_DRAM_CLASS_W] == SME_DRAM_CLASS_W'(client));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_take) begin
      r_idx_q    <= m_axi_rid[SME_DRAM_IDX_W-1:0];
      r_data_q   <= m_axi_rdata;
      r_resp_q   <= sme_resp_e'(m_axi_rresp);
      r_poison_q <= m_axi_ruser;
    end
    if (b_take) begin
      b_idx_q  <= m_axi_bid[SME_DRAM_IDX_W-1:0];
      b_resp_q <= sme_resp_e'(m_axi_bresp);
    end
  end

  assign data.r_valid = r_valid_q[SME_DCLASS_DATA];
  assign mshr.r_valid = r_valid_q[SME_DCLASS_MSHR];
  assign evict.r_valid = r_valid_q[SME_DCLASS_EVICT];
  assign rekey.r_valid = r_valid_q[SME_DCLASS_REKEY];
  assign data.b_valid = b_valid_q[SME_DCLASS_DATA];
  assign mshr.b_valid = b_valid_q[SME_DCLASS_MSHR];
  assign evict.b_valid = b_valid_q[SME_DCLASS_EVICT];
  assign rekey.b_valid = b_valid_q[SME_DCLASS_REKEY];

  assign data.r_idx    = r_idx_q;
  assign mshr.r_idx    = r_idx_q;
  assign evict.r_idx   = r_idx_q;
  assign rekey.r_idx   = r_idx_q;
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
  assign data.b_idx    = b_idx_q;
  assign mshr.b_idx    = b_idx_q;
  assign evict.b_idx   = b_idx_q;
  assign rekey.b_idx   = b_idx_q;
  assign data.b_resp   = b_resp_q;
  assign mshr.b_resp   = b_resp_q;
  assign evict.b_resp  = b_resp_q;
  assign rekey.b_resp  = b_resp_q;

endmodule
