// Two clients on the metadata cache's request port: the rekey unit first, then the tracker
module sme_mcache_port (
    sme_meta_if.cache trk,
    sme_meta_if.cache rekey,
    sme_meta_if.trk   cache
);

  localparam int unsigned TRK_W = trk.ENTRY_W;
  localparam int unsigned REKEY_W = rekey.ENTRY_W;
  localparam int unsigned ENTRY_W = cache.ENTRY_W;

  // Counter requests
  assign cache.ctr_req_valid = rekey.ctr_req_valid || trk.ctr_req_valid;
  assign cache.ctr_req_inc = rekey.ctr_req_valid ? rekey.ctr_req_inc : trk.ctr_req_inc;
  assign cache.ctr_req_roll = rekey.ctr_req_valid ? rekey.ctr_req_roll : trk.ctr_req_roll;
  assign cache.ctr_req_line = rekey.ctr_req_valid ? rekey.ctr_req_line : trk.ctr_req_line;
  assign cache.ctr_req_keyid = rekey.ctr_req_valid ? rekey.ctr_req_keyid : trk.ctr_req_keyid;
  assign cache.ctr_req_entry = rekey.ctr_req_valid ? {1'b1, (ENTRY_W - 1)'(rekey.ctr_req_entry)}
      : {1'b0, (ENTRY_W - 1)'(trk.ctr_req_entry)};
  assign rekey.ctr_req_ready = cache.ctr_req_ready;
  assign trk.ctr_req_ready = cache.ctr_req_ready && !rekey.ctr_req_valid;

  // Counter responses, by the client bit of the entry
  assign rekey.ctr_rsp_valid = cache.ctr_rsp_valid && cache.ctr_rsp_entry[ENTRY_W-1];
  assign trk.ctr_rsp_valid = cache.ctr_rsp_valid && !cache.ctr_rsp_entry[ENTRY_W-1];
  assign rekey.ctr_rsp_entry = REKEY_W'(cache.ctr_rsp_entry[ENTRY_W-2:0]);
  assign trk.ctr_rsp_entry = TRK_W'(cache.ctr_rsp_entry[ENTRY_W-2:0]);
  assign rekey.ctr_rsp_major = cache.ctr_rsp_major;
  assign trk.ctr_rsp_major = cache.ctr_rsp_major;
  assign rekey.ctr_rsp_minor = cache.ctr_rsp_minor;
  assign trk.ctr_rsp_minor = cache.ctr_rsp_minor;
  assign rekey.ctr_rsp_overflow = cache.ctr_rsp_overflow;
  assign trk.ctr_rsp_overflow = cache.ctr_rsp_overflow;
  assign rekey.ctr_rsp_fail = cache.ctr_rsp_fail;
  assign trk.ctr_rsp_fail = cache.ctr_rsp_fail;
  assign rekey.ctr_rsp_line = cache.ctr_rsp_line;
  assign trk.ctr_rsp_line = cache.ctr_rsp_line;

  assign rekey.ctr_rsp_again = cache.ctr_rsp_again;
  assign trk.ctr_rsp_again = cache.ctr_rsp_again;

  // Counter answers from the wait lists
  assign rekey.ctr_ans_valid = cache.ctr_ans_valid && cache.ctr_ans_entry[ENTRY_W-1];
  assign trk.ctr_ans_valid = cache.ctr_ans_valid && !cache.ctr_ans_entry[ENTRY_W-1];
  assign rekey.ctr_ans_entry = REKEY_W'(cache.ctr_ans_entry[ENTRY_W-2:0]);
  assign trk.ctr_ans_entry = TRK_W'(cache.ctr_ans_entry[ENTRY_W-2:0]);
  assign rekey.ctr_ans_major = cache.ctr_ans_major;
  assign trk.ctr_ans_major = cache.ctr_ans_major;
  assign rekey.ctr_ans_minor = cache.ctr_ans_minor;
  assign trk.ctr_ans_minor = cache.ctr_ans_minor;
  assign rekey.ctr_ans_overflow = cache.ctr_ans_overflow;
  assign trk.ctr_ans_overflow = cache.ctr_ans_overflow;
  assign rekey.ctr_ans_fail = cache.ctr_ans_fail;
  assign trk.ctr_ans_fail = cache.ctr_ans_fail;
  assign rekey.ctr_ans_line = cache.ctr_ans_line;
  assign trk.ctr_ans_line = cache.ctr_ans_line;
  assign rekey.ctr_ans_again = cache.ctr_ans_again;
  assign trk.ctr_ans_again = cache.ctr_ans_again;

  // MAC requests
  assign cache.mac_req_valid = rekey.mac_req_valid || trk.mac_req_valid;
  assign cache.mac_req_write = rekey.mac_req_valid ? rekey.mac_req_write : trk.mac_req_write;
  assign cache.mac_req_line = rekey.mac_req_valid ? rekey.mac_req_line : trk.mac_req_line;
  assign cache.mac_req_tag = rekey.mac_req_valid ? rekey.mac_req_tag : trk.mac_req_tag;
  assign cache.mac_req_keyid = rekey.mac_req_valid ? rekey.mac_req_keyid : trk.mac_req_keyid;
  assign cache.mac_req_entry = rekey.mac_req_valid ? {1'b1, (ENTRY_W - 1)'(rekey.mac_req_entry)}
      : {1'b0, (ENTRY_W - 1)'(trk.mac_req_entry)};
  assign rekey.mac_req_ready = cache.mac_req_ready;
  assign trk.mac_req_ready = cache.mac_req_ready && !rekey.mac_req_valid;

  // MAC responses
  assign rekey.mac_rsp_valid = cache.mac_rsp_valid && cache.mac_rsp_entry[ENTRY_W-1];
  assign trk.mac_rsp_valid = cache.mac_rsp_valid && !cache.mac_rsp_entry[ENTRY_W-1];
  assign rekey.mac_rsp_entry = REKEY_W'(cache.mac_rsp_entry[ENTRY_W-2:0]);
  assign trk.mac_rsp_entry = TRK_W'(cache.mac_rsp_entry[ENTRY_W-2:0]);
  assign rekey.mac_rsp_slot = cache.mac_rsp_slot;
  assign trk.mac_rsp_slot = cache.mac_rsp_slot;
  assign rekey.mac_rsp_fail = cache.mac_rsp_fail;
  assign trk.mac_rsp_fail = cache.mac_rsp_fail;
  assign rekey.mac_rsp_again = cache.mac_rsp_again;
  assign trk.mac_rsp_again = cache.mac_rsp_again;

  // MAC answers from the wait lists
  assign rekey.mac_ans_valid = cache.mac_ans_valid && cache.mac_ans_entry[ENTRY_W-1];
  assign trk.mac_ans_valid = cache.mac_ans_valid && !cache.mac_ans_entry[ENTRY_W-1];
  assign rekey.mac_ans_entry = REKEY_W'(cache.mac_ans_entry[ENTRY_W-2:0]);
  assign trk.mac_ans_entry = TRK_W'(cache.mac_ans_entry[ENTRY_W-2:0]);
  assign rekey.mac_ans_slot = cache.mac_ans_slot;
  assign trk.mac_ans_slot = cache.mac_ans_slot;
  assign rekey.mac_ans_fail = cache.mac_ans_fail;
  assign trk.mac_ans_fail = cache.mac_ans_fail;
  assign rekey.mac_ans_again = cache.mac_ans_again;
  assign trk.mac_ans_again = cache.mac_ans_again;

endmodule
