// Idle AES requester for a lane share that has no unit behind it yet
module sme_aes_idle (
    sme_aes_if.client aes
);
  import sme_pkg::*;

  assign aes.req_valid    = 1'b0;
  assign aes.req_keyid    = '0;
  assign aes.req_internal = 1'b0;
  assign aes.req_key_sel  = SME_KSEL_ENC;
  assign aes.req_data     = '0;
  assign aes.req_tag      = '0;

endmodule
