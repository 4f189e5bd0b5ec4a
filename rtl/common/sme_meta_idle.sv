// Idle metadata cache side until the cache is wired in; no request is ever taken
module sme_meta_idle (
    sme_meta_if.cache meta
);

  logic unused_requests;

  assign meta.ctr_req_ready = 1'b0;
  assign meta.ctr_rsp_valid = 1'b0;
  assign meta.ctr_rsp_entry = '0;
  assign meta.ctr_rsp_major = '0;
  assign meta.ctr_rsp_minor = '0;
  assign meta.ctr_rsp_overflow = 1'b0;
  assign meta.ctr_rsp_fail = 1'b0;
  assign meta.mac_req_ready = 1'b0;
  assign meta.mac_rsp_valid = 1'b0;
  assign meta.mac_rsp_entry = '0;
  assign meta.mac_rsp_slot = '0;
  assign meta.mac_rsp_fail = 1'b0;

  // Nothing serves the requests yet
  /* verilator lint_off UNUSEDSIGNAL */
  assign unused_requests = ^{meta.ctr_req_valid, meta.ctr_req_inc, meta.ctr_req_line,
                             meta.ctr_req_keyid, meta.ctr_req_entry, meta.mac_req_valid,
                             meta.mac_req_write, meta.mac_req_line, meta.mac_req_tag,
                             meta.mac_req_keyid, meta.mac_req_entry};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
