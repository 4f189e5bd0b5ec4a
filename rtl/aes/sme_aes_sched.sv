// Admission scheduler of one lane group. It grants one requester per clock with the shared
// age-bounded priority grant, combinationally on req_valid, and starts the key read of the
// chosen request in the same cycle.
module sme_aes_sched
  import sme_pkg::*;
#(
    parameter int unsigned REQUESTERS = 5,
    parameter int unsigned AGE_LIMIT  = 48,
    parameter int unsigned DATA_W     = SME_BLOCK_W,
    parameter int unsigned TAG_W      = 8
) (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic               [REQUESTERS-1:0]             req_valid,
    input  sme_keyid_t         [REQUESTERS-1:0]             req_keyid,
    input  logic               [REQUESTERS-1:0]             req_internal,
    input  sme_key_sel_e       [REQUESTERS-1:0]             req_key_sel,
    input  logic               [REQUESTERS-1:0][DATA_W-1:0] req_data,
    input  logic               [REQUESTERS-1:0][ TAG_W-1:0] req_tag,
    output logic               [REQUESTERS-1:0]             req_ready,
           sme_keyrd_if.reader                              keyrd,
    output logic                                            sel_valid,
    output logic                                            sel_decrypt,
    output logic               [REQUESTERS-1:0]             sel_route,
    output logic               [     TAG_W-1:0]             sel_tag,
    output logic               [    DATA_W-1:0]             sel_data
);

  sme_grant #(
      .REQUESTERS(REQUESTERS),
      .AGE_LIMIT (AGE_LIMIT)
  ) u_grant (
      .clk      (clk),
      .rst_n    (rst_n),
      .req_valid(req_valid),
      .req_grant(req_ready)
  );

  // Selected request
  always_comb begin
    sme_keyid_t         keyid;
    logic               internal;
    logic         [1:0] key_sel_bits;
    sme_key_sel_e       key_sel;

    keyid = '0;
    internal = 1'b0;
    key_sel_bits = '0;
    sel_tag = '0;
    sel_data = '0;
    for (int unsigned i = 0; i < REQUESTERS; i++) begin
      if (req_ready[i]) begin
        keyid = keyid | req_keyid[i];
        internal = internal | req_internal[i];
        key_sel_bits = key_sel_bits | req_key_sel[i];
        sel_tag = sel_tag | req_tag[i];
        sel_data = sel_data | req_data[i];
      end
    end

    // The internal key always encrypts
    key_sel = internal ? SME_KSEL_ENC : sme_key_sel_e'(key_sel_bits);

    keyrd.valid = |req_ready;
    keyrd.keyid = keyid;
    keyrd.internal = internal;
    keyrd.key_sel = key_sel;
    sel_valid = |req_ready;
    sel_decrypt = (key_sel == SME_KSEL_DEC);
    sel_route = req_ready;
  end

endmodule
