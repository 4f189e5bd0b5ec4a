// Assertions bound into sme_ghash
module sme_ghash_chk (
    input logic clk,
    input logic rst_n,

    sme_ghash_if.unit  trk_rd,
    sme_ghash_if.unit  trk_wr,
    sme_ghash_if.unit  meta,
    sme_ghash_if.unit  rekey,
    sme_hpow_if.reader hpow
);

  localparam int unsigned CLIENTS = 4;
  localparam int unsigned LAT = trk_rd.LATENCY;
  localparam int unsigned ENTRY_W = trk_rd.ENTRY_W;
  localparam int unsigned TAG_W = sme_pkg::SME_TAG_W;
  // Each client ahead in the round robin may hold the offer for three cycles
  localparam int unsigned WAIT_MAX = CLIENTS * 3 + 1;

  logic [CLIENTS-1:0] valid;
  logic [CLIENTS-1:0] ready;
  logic [CLIENTS-1:0] rsp_valid;
  logic [CLIENTS-1:0][ENTRY_W-1:0] entry;
  logic [CLIENTS-1:0][ENTRY_W-1:0] rsp_entry;
  logic [CLIENTS-1:0][TAG_W-1:0] expect_tag;
  logic [CLIENTS-1:0][TAG_W-1:0] rsp_tag;
  logic [CLIENTS-1:0] rsp_match;
  logic [CLIENTS-1:0][sme_pkg::SME_KEYID_W-1:0] keyid;
  logic [CLIENTS-1:0] internal;

  assign valid = {rekey.req_valid, meta.req_valid, trk_wr.req_valid, trk_rd.req_valid};
  assign ready = {rekey.req_ready, meta.req_ready, trk_wr.req_ready, trk_rd.req_ready};
  assign rsp_valid = {rekey.rsp_valid, meta.rsp_valid, trk_wr.rsp_valid, trk_rd.rsp_valid};
  assign entry = {rekey.req_entry, meta.req_entry, trk_wr.req_entry, trk_rd.req_entry};
  assign rsp_entry = {rekey.rsp_entry, meta.rsp_entry, trk_wr.rsp_entry, trk_rd.rsp_entry};
  assign expect_tag = {rekey.req_expect, meta.req_expect, trk_wr.req_expect, trk_rd.req_expect};
  assign rsp_tag = {rekey.rsp_tag, meta.rsp_tag, trk_wr.rsp_tag, trk_rd.rsp_tag};
  assign rsp_match = {rekey.rsp_match, meta.rsp_match, trk_wr.rsp_match, trk_rd.rsp_match};
  assign keyid = {rekey.req_keyid, meta.req_keyid, trk_wr.req_keyid, trk_rd.req_keyid};
  assign internal = {
    rekey.req_internal, meta.req_internal, trk_wr.req_internal, trk_rd.req_internal
  };

  // Grant history and waiting time, cleared by reset because the pipeline drops its lines
  logic [CLIENTS-1:0][LAT-1:0] history;
  int unsigned wait_cycles[CLIENTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      history <= '0;
      for (int c = 0; c < CLIENTS; c++) begin
        wait_cycles[c] <= 0;
      end
    end else begin
      for (int c = 0; c < CLIENTS; c++) begin
        history[c] <= {history[c][LAT-2:0], valid[c] && ready[c]};
        wait_cycles[c] <= (valid[c] && !ready[c]) ? wait_cycles[c] + 1 : 0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // One client offered the datapath in each clock
  a_one_ready :
  assert property ($onehot0(ready));
  a_ready_known :
  assert property (!$isunknown(ready));

  // Power read of the granted request, a cycle after its grant
  a_hpow_valid :
  assert property (hpow.valid == ($past((ready & valid) != '0)));

  for (genvar c = 0; c < CLIENTS; c++) begin : g_client
    a_req_valid_known :
    assert property (!$isunknown(valid[c]));
    a_req_known :
    assert property (valid[c] |-> !$isunknown({entry[c], keyid[c], internal[c]}));
    a_rsp_valid_known :
    assert property (!$isunknown(rsp_valid[c]));
    a_rsp_known :
    assert property (rsp_valid[c] |-> !$isunknown({rsp_entry[c], rsp_match[c]}));

    a_hpow_key :
    assert property (ready[c] && valid[c] |=> hpow.keyid == $past(
        keyid[c]
    ) && hpow.internal == $past(
        internal[c]
    ));

    // Fixed latency to the client that was granted
    a_rsp_lat :
    assert property (rsp_valid[c] == history[c][LAT-1]);
    a_rsp_entry :
    assert property (rsp_valid[c] |-> rsp_entry[c] == $past(entry[c], LAT));
    a_rsp_match :
    assert property (rsp_valid[c] |-> rsp_match[c] == (rsp_tag[c] == $past(expect_tag[c], LAT)));

    // No starvation
    a_wait_bound :
    assert property (wait_cycles[c] <= WAIT_MAX);
  end

endmodule

bind sme_ghash sme_ghash_chk u_ghash_chk (
    .clk   (clk),
    .rst_n (rst_n),
    .trk_rd(trk_rd),
    .trk_wr(trk_wr),
    .meta  (meta),
    .rekey (rekey),
    .hpow  (hpow)
);
