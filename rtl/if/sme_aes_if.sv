// One requester of an AES lane group; the result follows a grant by exactly SME_AES_LAT cycles
interface sme_aes_if #(
    parameter int unsigned BLOCKS = 4,
    parameter int unsigned TAG_W  = 8
);
  import sme_pkg::*;

  logic                                  req_valid;
  logic                                  req_ready;
  sme_keyid_t                            req_keyid;
  logic                                  req_internal;
  sme_key_sel_e                          req_key_sel;
  logic         [BLOCKS*SME_BLOCK_W-1:0] req_data;
  logic         [             TAG_W-1:0] req_tag;

  logic                                  rsp_valid;
  logic         [BLOCKS*SME_BLOCK_W-1:0] rsp_data;
  logic         [             TAG_W-1:0] rsp_tag;

  modport client(
      output req_valid,
      output req_keyid,
      output req_internal,
      output req_key_sel,
      output req_data,
      output req_tag,
      input req_ready,
      input rsp_valid,
      input rsp_data,
      input rsp_tag
  );
  modport lane(
      input req_valid,
      input req_keyid,
      input req_internal,
      input req_key_sel,
      input req_data,
      input req_tag,
      output req_ready,
      output rsp_valid,
      output rsp_data,
      output rsp_tag
  );
endinterface
