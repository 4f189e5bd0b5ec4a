// Idle GHASH client for a share that has no unit behind it yet
module sme_ghash_idle (
    sme_ghash_if.client ghash
);

  logic unused_result;

  assign ghash.req_valid = 1'b0;
  assign ghash.req_meta = 1'b0;
  assign ghash.req_keyid = '0;
  assign ghash.req_internal = 1'b0;
  assign ghash.req_line = '0;
  assign ghash.req_data = '0;
  assign ghash.req_mask = '0;
  assign ghash.req_expect = '0;
  assign ghash.req_entry = '0;

  // Nothing is ever granted or returned here
  /* verilator lint_off UNUSEDSIGNAL */
  assign unused_result = ^{
    ghash.req_ready, ghash.rsp_valid, ghash.rsp_entry, ghash.rsp_tag, ghash.rsp_match
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
