// Assertions bound into sme_ghash
module sme_ghash_chk (
    input logic clk,
    input logic rst_n,

    sme_ghash_if.unit  ghash,
    sme_hpow_if.reader hpow
);

  localparam int unsigned LAT = ghash.LATENCY;

  // Request history, cleared by reset because the pipeline drops its lines
  logic [LAT-1:0] history;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
    end else begin
      history <= {history[LAT-2:0], ghash.req_valid};
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known controls
  a_req_valid_known :
  assert property (!$isunknown(ghash.req_valid));
  a_req_known :
  assert property (ghash.req_valid |-> !$isunknown(
      {ghash.req_meta, ghash.req_keyid, ghash.req_internal, ghash.req_entry}
  ));
  a_rsp_valid_known :
  assert property (!$isunknown(ghash.rsp_valid));
  a_rsp_known :
  assert property (ghash.rsp_valid |-> !$isunknown({ghash.rsp_entry, ghash.rsp_match}));

  // Power read in the request cycle
  a_hpow_valid :
  assert property (hpow.valid == ghash.req_valid);
  a_hpow_key :
  assert property (hpow.valid |->
      hpow.keyid == ghash.req_keyid && hpow.internal == ghash.req_internal);

  // Fixed latency, in order
  a_rsp_lat :
  assert property (ghash.rsp_valid == history[LAT-1]);
  a_rsp_entry :
  assert property (ghash.rsp_valid |-> ghash.rsp_entry == $past(ghash.req_entry, LAT));

  // Match is the compare of the returned tag
  a_rsp_match :
  assert property (ghash.rsp_valid |-> ghash.rsp_match == (ghash.rsp_tag == $past(
      ghash.req_expect, LAT
  )));

endmodule

bind sme_ghash sme_ghash_chk u_ghash_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .ghash(ghash),
    .hpow (hpow)
);
