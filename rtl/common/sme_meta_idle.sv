// Tracker side of the metadata interface while no tracker path uses it
module sme_meta_idle (
    sme_meta_if.trk meta
);

  assign meta.ctr_req_valid = 1'b0;
  assign meta.ctr_req_inc   = 1'b0;
  assign meta.ctr_req_line  = '0;
  assign meta.ctr_req_keyid = '0;
  assign meta.ctr_req_entry = '0;
  assign meta.mac_req_valid = 1'b0;
  assign meta.mac_req_write = 1'b0;
  assign meta.mac_req_line  = '0;
  assign meta.mac_req_tag   = '0;
  assign meta.mac_req_keyid = '0;
  assign meta.mac_req_entry = '0;

  // Responses have no reader here
  /* verilator lint_off UNUSEDSIGNAL */
  logic responses_unused;
  assign responses_unused = ^{
    meta.ctr_req_ready,
    meta.ctr_rsp_valid,
    meta.ctr_rsp_entry,
    meta.ctr_rsp_major,
    meta.ctr_rsp_minor,
    meta.ctr_rsp_overflow,
    meta.ctr_rsp_fail,
    meta.mac_req_ready,
    meta.mac_rsp_valid,
    meta.mac_rsp_entry,
    meta.mac_rsp_slot,
    meta.mac_rsp_fail
  };
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
