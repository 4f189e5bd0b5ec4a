// Handshake, latency and fairness checks for one lane group of sme_aes
module sme_aes_chk
  import sme_pkg::*;
#(
    parameter int unsigned REQUESTERS = 5,
    parameter int unsigned TAG_W      = 8,
    parameter int unsigned MAX_WAIT   = 64
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic         [REQUESTERS-1:0]            req_valid,
    input logic         [REQUESTERS-1:0]            req_ready,
    input sme_key_sel_e [REQUESTERS-1:0]            req_key_sel,
    input logic         [REQUESTERS-1:0][TAG_W-1:0] req_tag,
    input logic         [REQUESTERS-1:0]            rsp_valid,
    input logic         [     TAG_W-1:0]            rsp_tag,
    input logic                                     keyrd_valid
);

  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 1);

  logic [SME_AES_LAT-1:0][REQUESTERS-1:0] grant_history;
  logic [SME_AES_LAT-1:0][TAG_W-1:0] tag_history;
  logic [TAG_W-1:0] granted_tag;
  logic [REQUESTERS-1:0][WAIT_W-1:0] wait_cycles;

  always_comb begin
    granted_tag = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (req_ready[i]) granted_tag = granted_tag | req_tag[i];
    end
  end

  // Grants and waits as the requesters see them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_history <= '0;
      wait_cycles   <= '0;
    end else begin
      grant_history <= {grant_history[SME_AES_LAT-2:0], req_valid & req_ready};
      for (int unsigned i = 0; i < REQUESTERS; i++) begin
        if (req_valid[i] && !req_ready[i] && wait_cycles[i] != WAIT_W'(MAX_WAIT)) begin
          wait_cycles[i] <= wait_cycles[i] + 1'b1;
        end else if (!req_valid[i] || req_ready[i]) begin
          wait_cycles[i] <= '0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    tag_history <= {tag_history[SME_AES_LAT-2:0], granted_tag};
  end

  // Scheduler
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> req_ready == '0);

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_ready));

  a_key_read_on_grant :
  assert property (@(posedge clk) disable iff (!rst_n) keyrd_valid == (|req_ready));

  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester
    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[i] |-> req_valid[i]);

    a_served_in_time :
    assert property (@(posedge clk) disable iff (!rst_n) wait_cycles[i] < WAIT_W'(MAX_WAIT));

    a_key_sel_known :
    assert property (@(posedge clk) disable iff (!rst_n)
      req_valid[i] |-> req_key_sel[i] inside {SME_KSEL_ENC, SME_KSEL_DEC, SME_KSEL_TWEAK});
  end

  // Results
  a_fixed_latency :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid == grant_history[SME_AES_LAT-1]);

  a_tag_returned :
  assert property (@(posedge clk) disable iff (!rst_n)
    |rsp_valid |-> rsp_tag == tag_history[SME_AES_LAT-1]);

endmodule

bind sme_aes sme_aes_chk #(
    .REQUESTERS(DATA_REQUESTERS),
    .TAG_W     (TAG_W)
) u_data_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (data_req_valid),
    .req_ready  (data_req_ready),
    .req_key_sel(data_req_key_sel),
    .req_tag    (data_req_tag),
    .rsp_valid  (data_rsp_valid),
    .rsp_tag    (data_out_tag),
    .keyrd_valid(keyrd_data.valid)
);

bind sme_aes sme_aes_chk #(
    .REQUESTERS(MASK_REQUESTERS),
    .TAG_W     (TAG_W)
) u_mask_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req_valid  (mask_req_valid),
    .req_ready  (mask_req_ready),
    .req_key_sel(mask_req_key_sel),
    .req_tag    (mask_req_tag),
    .rsp_valid  (mask_rsp_valid),
    .rsp_tag    (mask_out_tag),
    .keyrd_valid(keyrd_mask.valid)
);
