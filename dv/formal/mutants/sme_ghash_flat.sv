// sme_ghash with flat ports, because a top-level interface port cannot be driven from outside
module sme_ghash_flat
  import sme_pkg::*;
#(
    parameter int unsigned CLIENTS = 4,
    parameter int unsigned ENTRY_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Clients in grant order: tracker read, tracker write, metadata, re-encryption
    input  logic       [CLIENTS-1:0]                req_valid,
    output logic       [CLIENTS-1:0]                req_ready,
    input  logic       [CLIENTS-1:0]                req_meta,
    input  sme_keyid_t [CLIENTS-1:0]                req_keyid,
    input  logic       [CLIENTS-1:0]                req_internal,
    input  sme_line_t  [CLIENTS-1:0]                req_line,
    input  sme_data_t  [CLIENTS-1:0]                req_data,
    input  logic       [CLIENTS-1:0][SME_TAG_W-1:0] req_mask,
    input  logic       [CLIENTS-1:0][SME_TAG_W-1:0] req_expect,
    input  logic       [CLIENTS-1:0][  ENTRY_W-1:0] req_entry,
    output logic       [CLIENTS-1:0]                rsp_valid,
    output logic       [CLIENTS-1:0][  ENTRY_W-1:0] rsp_entry,
    output logic       [CLIENTS-1:0][SME_TAG_W-1:0] rsp_tag,
    output logic       [CLIENTS-1:0]                rsp_match,

    // Powers of H
    output logic                                    hpow_valid,
    output sme_keyid_t                              hpow_keyid,
    output logic                                    hpow_internal,
    input  logic       [SME_HPOW_N*SME_BLOCK_W-1:0] hpow_value
);

  sme_ghash_if #(.ENTRY_W(ENTRY_W)) client_bus[CLIENTS] ();
  sme_hpow_if hpow_bus ();

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    assign client_bus[c].req_valid = req_valid[c];
    assign client_bus[c].req_meta = req_meta[c];
    assign client_bus[c].req_keyid = req_keyid[c];
    assign client_bus[c].req_internal = req_internal[c];
    assign client_bus[c].req_line = req_line[c];
    assign client_bus[c].req_data = req_data[c];
    assign client_bus[c].req_mask = req_mask[c];
    assign client_bus[c].req_expect = req_expect[c];
    assign client_bus[c].req_entry = req_entry[c];

    assign req_ready[c] = client_bus[c].req_ready;
    assign rsp_valid[c] = client_bus[c].rsp_valid;
    assign rsp_entry[c] = client_bus[c].rsp_entry;
    assign rsp_tag[c] = client_bus[c].rsp_tag;
    assign rsp_match[c] = client_bus[c].rsp_match;
  end

  assign hpow_valid = hpow_bus.valid;
  assign hpow_keyid = hpow_bus.keyid;
  assign hpow_internal = hpow_bus.internal;
  assign hpow_bus.hpow = hpow_value;

  sme_ghash u_ghash (
      .clk   (clk),
      .rst_n (rst_n),
      .trk_rd(client_bus[0]),
      .trk_wr(client_bus[1]),
      .meta  (client_bus[2]),
      .rekey (client_bus[3]),
      .hpow  (hpow_bus)
  );

endmodule
