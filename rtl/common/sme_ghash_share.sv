// Two GHASH clients on a hash unit with one request port. The first client always wins,
// and each result goes back to the client that was granted LATENCY cycles before.
module sme_ghash_share (
    input logic clk,
    input logic rst_n,

    sme_ghash_if.unit   first,
    sme_ghash_if.unit   second,
    sme_ghash_if.client unit
);

  localparam int unsigned LATENCY = unit.LATENCY;
  localparam int unsigned ENTRY_W = unit.ENTRY_W;

  logic               second_sel;
  logic [LATENCY-1:0] second_q;

  assign second_sel = !first.req_valid;
  assign first.req_ready = unit.req_ready;
  assign second.req_ready = unit.req_ready && second_sel;

  assign unit.req_valid = first.req_valid || second.req_valid;
  assign unit.req_meta = second_sel ? second.req_meta : first.req_meta;
  assign unit.req_keyid = second_sel ? second.req_keyid : first.req_keyid;
  assign unit.req_internal = second_sel ? second.req_internal : first.req_internal;
  assign unit.req_line = second_sel ? second.req_line : first.req_line;
  assign unit.req_data = second_sel ? second.req_data : first.req_data;
  assign unit.req_mask = second_sel ? second.req_mask : first.req_mask;
  assign unit.req_expect = second_sel ? second.req_expect : first.req_expect;
  assign unit.req_entry = second_sel ? ENTRY_W'(second.req_entry) : ENTRY_W'(first.req_entry);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_q <= '0;
    end else begin
      second_q <= {second_q[LATENCY-2:0], second.req_valid && second.req_ready};
    end
  end

  assign first.rsp_valid  = unit.rsp_valid && !second_q[LATENCY-1];
  assign first.rsp_entry  = unit.rsp_entry;
  assign first.rsp_tag    = unit.rsp_tag;
  assign first.rsp_match  = unit.rsp_match;
  assign second.rsp_valid = unit.rsp_valid && second_q[LATENCY-1];
  assign second.rsp_entry = unit.rsp_entry;
  assign second.rsp_tag   = unit.rsp_tag;
  assign second.rsp_match = unit.rsp_match;

endmodule
