// Flat-port wrapper of sme_aes for the C++ testbench
module sme_aes_tb
  import sme_pkg::*;
#(
    parameter int unsigned TAG_W = 8
) (
    input  logic                                                    clk,
    input  logic                                                    rst_n,
    input  logic [            4:0]                                  data_req_valid,
    input  logic [            4:0][                SME_KEYID_W-1:0] data_req_keyid,
    input  logic [            4:0]                                  data_req_internal,
    input  logic [            4:0][                            1:0] data_req_key_sel,
    input  logic [            4:0][SME_LINE_BLOCKS*SME_BLOCK_W-1:0] data_req_data,
    input  logic [            4:0][                      TAG_W-1:0] data_req_tag,
    output logic [            4:0]                                  data_req_ready,
    output logic [            4:0]                                  data_rsp_valid,
    output logic [            4:0][SME_LINE_BLOCKS*SME_BLOCK_W-1:0] data_rsp_data,
    output logic [            4:0][                      TAG_W-1:0] data_rsp_tag,
    input  logic [            3:0]                                  mask_req_valid,
    input  logic [            3:0][                SME_KEYID_W-1:0] mask_req_keyid,
    input  logic [            3:0]                                  mask_req_internal,
    input  logic [            3:0][                            1:0] mask_req_key_sel,
    input  logic [            3:0][                SME_BLOCK_W-1:0] mask_req_data,
    input  logic [            3:0][                      TAG_W-1:0] mask_req_tag,
    output logic [            3:0]                                  mask_req_ready,
    output logic [            3:0]                                  mask_rsp_valid,
    output logic [            3:0][                SME_BLOCK_W-1:0] mask_rsp_data,
    output logic [            3:0][                      TAG_W-1:0] mask_rsp_tag,
    output logic                                                    keyrd_data_valid,
    output logic [SME_KEYID_W-1:0]                                  keyrd_data_keyid,
    output logic                                                    keyrd_data_internal,
    output logic [            1:0]                                  keyrd_data_key_sel,
    input  logic [  SME_KEY_W-1:0]                                  keyrd_data_key,
    output logic                                                    keyrd_mask_valid,
    output logic [SME_KEYID_W-1:0]                                  keyrd_mask_keyid,
    output logic                                                    keyrd_mask_internal,
    output logic [            1:0]                                  keyrd_mask_key_sel,
    input  logic [  SME_KEY_W-1:0]                                  keyrd_mask_key
);

  sme_keyrd_if keyrd_data ();
  sme_keyrd_if keyrd_mask ();
  sme_aes_if #(
      .BLOCKS(SME_LINE_BLOCKS),
      .TAG_W (TAG_W)
  ) data_bus[5] ();
  sme_aes_if #(
      .BLOCKS(1),
      .TAG_W (TAG_W)
  ) mask_bus[4] ();

  for (genvar i = 0; i < 5; i++) begin : g_data
    assign data_bus[i].req_valid = data_req_valid[i];
    assign data_bus[i].req_keyid = data_req_keyid[i];
    assign data_bus[i].req_internal = data_req_internal[i];
    assign data_bus[i].req_key_sel = sme_key_sel_e'(data_req_key_sel[i]);
    assign data_bus[i].req_data = data_req_data[i];
    assign data_bus[i].req_tag = data_req_tag[i];
    assign data_req_ready[i] = data_bus[i].req_ready;
    assign data_rsp_valid[i] = data_bus[i].rsp_valid;
    assign data_rsp_data[i] = data_bus[i].rsp_data;
    assign data_rsp_tag[i] = data_bus[i].rsp_tag;
  end

  for (genvar i = 0; i < 4; i++) begin : g_mask
    assign mask_bus[i].req_valid = mask_req_valid[i];
    assign mask_bus[i].req_keyid = mask_req_keyid[i];
    assign mask_bus[i].req_internal = mask_req_internal[i];
    assign mask_bus[i].req_key_sel = sme_key_sel_e'(mask_req_key_sel[i]);
    assign mask_bus[i].req_data = mask_req_data[i];
    assign mask_bus[i].req_tag = mask_req_tag[i];
    assign mask_req_ready[i] = mask_bus[i].req_ready;
    assign mask_rsp_valid[i] = mask_bus[i].rsp_valid;
    assign mask_rsp_data[i] = mask_bus[i].rsp_data;
    assign mask_rsp_tag[i] = mask_bus[i].rsp_tag;
  end

  assign keyrd_data_valid = keyrd_data.valid;
  assign keyrd_data_keyid = keyrd_data.keyid;
  assign keyrd_data_internal = keyrd_data.internal;
  assign keyrd_data_key_sel = keyrd_data.key_sel;
  assign keyrd_data.key = keyrd_data_key;
  assign keyrd_mask_valid = keyrd_mask.valid;
  assign keyrd_mask_keyid = keyrd_mask.keyid;
  assign keyrd_mask_internal = keyrd_mask.internal;
  assign keyrd_mask_key_sel = keyrd_mask.key_sel;
  assign keyrd_mask.key = keyrd_mask_key;

  sme_aes u_aes (
      .clk       (clk),
      .rst_n     (rst_n),
      .keyrd_data(keyrd_data),
      .keyrd_mask(keyrd_mask),
      .xts_rd    (data_bus[0]),
      .gcm_rd    (data_bus[1]),
      .rekey     (data_bus[2]),
      .xts_wr    (data_bus[3]),
      .gcm_wr    (data_bus[4]),
      .meta      (mask_bus[0]),
      .tweak     (mask_bus[1]),
      .mask      (mask_bus[2]),
      .keys      (mask_bus[3])
  );

endmodule
