// Grant among the DRAM clients: metadata classes round robin ahead of data, with a wait bound for data
module sme_axi_out_arb
  import sme_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned DATA_WAIT_MAX = 3
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               enable,
    input  logic [CLIENTS-1:0] request,
    output logic [CLIENTS-1:0] grant
);

  localparam int unsigned DATA = int'(SME_DCLASS_DATA);
  localparam int unsigned META = CLIENTS - 1;
  localparam int unsigned PTR_W = $clog2(META);
  localparam int unsigned WAIT_W = $clog2(DATA_WAIT_MAX + 1);

  logic [  META-1:0] meta_request;
  logic [  META-1:0] meta_grant;
  logic [ PTR_W-1:0] meta_first;
  logic [ PTR_W-1:0] meta_winner;
  logic [WAIT_W-1:0] data_wait;
  logic              data_grant;

  // Data is client 0, metadata classes follow
  assign meta_request = request[CLIENTS-1:1];

  // Round robin from meta_first
  always_comb begin
    int candidate;
    meta_grant  = '0;
    meta_winner = meta_first;
    for (int offset = META - 1; offset >= 0; offset--) begin
      candidate = int'(meta_first) + offset;
      if (candidate >= META) begin
        candidate = candidate - META;
      end
      if (meta_request[candidate]) begin
        meta_grant = '0;
        meta_grant[candidate] = 1'b1;
        meta_winner = PTR_W'(candidate);
      end
    end
  end

  // Data goes first once it has lost DATA_WAIT_MAX grants in a row
  assign data_grant = enable && request[DATA]
      && ((data_wait == WAIT_W'(DATA_WAIT_MAX)) || (meta_request == '0));

  always_comb begin
    grant = '0;
    if (data_grant) begin
      grant[DATA] = 1'b1;
    end else if (enable) begin
      grant[CLIENTS-1:1] = meta_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_first <= '0;
      data_wait  <= '0;
    end else if (enable) begin
      if (!data_grant && (meta_request != '0)) begin
        meta_first <= (meta_winner == PTR_W'(META - 1)) ? '0 : meta_winner + 1'b1;
      end
      if (data_grant || !request[DATA]) begin
        data_wait <= '0;
      end else if (meta_request != '0) begin
        data_wait <= data_wait + 1'b1;
      end
    end
  end

endmodule
