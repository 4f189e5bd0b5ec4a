// Flat-port harness around sme_ghash for the C++ testbench
module sme_ghash_tb
  import sme_pkg::*;
#(
    parameter int unsigned ENTRY_W = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic                       req_valid,
    input  logic                       req_meta,
    input  sme_keyid_t                 req_keyid,
    input  logic                       req_internal,
    input  sme_line_t                  req_line,
    input  sme_data_t                  req_data,
    input  logic       [SME_TAG_W-1:0] req_mask,
    input  logic       [SME_TAG_W-1:0] req_expect,
    input  logic       [  ENTRY_W-1:0] req_entry,
    output logic                       rsp_valid,
    output logic       [  ENTRY_W-1:0] rsp_entry,
    output logic       [SME_TAG_W-1:0] rsp_tag,
    output logic                       rsp_match,

    output logic                                    hpow_valid,
    output sme_keyid_t                              hpow_keyid,
    output logic                                    hpow_internal,
    input  logic       [SME_HPOW_N*SME_BLOCK_W-1:0] hpow_data
);

  sme_ghash_if #(.ENTRY_W(ENTRY_W)) ghash_bus ();
  sme_hpow_if hpow_bus ();

  assign ghash_bus.req_valid    = req_valid;
  assign ghash_bus.req_meta     = req_meta;
  assign ghash_bus.req_keyid    = req_keyid;
  assign ghash_bus.req_internal = req_internal;
  assign ghash_bus.req_line     = req_line;
  assign ghash_bus.req_data     = req_data;
  assign ghash_bus.req_mask     = req_mask;
  assign ghash_bus.req_expect   = req_expect;
  assign ghash_bus.req_entry    = req_entry;

  assign rsp_valid              = ghash_bus.rsp_valid;
  assign rsp_entry              = ghash_bus.rsp_entry;
  assign rsp_tag                = ghash_bus.rsp_tag;
  assign rsp_match              = ghash_bus.rsp_match;

  assign hpow_valid             = hpow_bus.valid;
  assign hpow_keyid             = hpow_bus.keyid;
  assign hpow_internal          = hpow_bus.internal;
  assign hpow_bus.hpow          = hpow_data;

  sme_ghash u_ghash (
      .clk  (clk),
      .rst_n(rst_n),
      .ghash(ghash_bus),
      .hpow (hpow_bus)
  );

endmodule
