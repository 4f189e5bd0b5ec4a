// Line requests to the GHASH unit and their tag results
interface sme_ghash_if #(
    parameter int unsigned ENTRY_W = 8
);
  import sme_pkg::*;

  // Cycles from a granted request to its result
  localparam int unsigned LATENCY = 6;

  // Request, taken when req_valid and req_ready are both high
  logic                       req_valid;
  logic                       req_ready;
  logic                       req_meta;
  sme_keyid_t                 req_keyid;
  logic                       req_internal;
  sme_line_t                  req_line;
  sme_data_t                  req_data;
  logic       [SME_TAG_W-1:0] req_mask;
  logic       [SME_TAG_W-1:0] req_expect;
  logic       [  ENTRY_W-1:0] req_entry;

  // Result, always accepted
  logic                       rsp_valid;
  logic       [  ENTRY_W-1:0] rsp_entry;
  logic       [SME_TAG_W-1:0] rsp_tag;
  logic                       rsp_match;

  modport client(
      output req_valid,
      output req_meta,
      output req_keyid,
      output req_internal,
      output req_line,
      output req_data,
      output req_mask,
      output req_expect,
      output req_entry,
      input req_ready,
      input rsp_valid,
      input rsp_entry,
      input rsp_tag,
      input rsp_match
  );
  modport unit(
      input req_valid,
      input req_meta,
      input req_keyid,
      input req_internal,
      input req_line,
      input req_data,
      input req_mask,
      input req_expect,
      input req_entry,
      output req_ready,
      output rsp_valid,
      output rsp_entry,
      output rsp_tag,
      output rsp_match
  );
endinterface
