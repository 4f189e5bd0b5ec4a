// Assertions bound into sme_rekey
module sme_rekey_chk
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_build_if.rekey  build,
    sme_inval_if.rekey  inval,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_dram_if.client  dram
);

  localparam int unsigned AES_LAT = SME_AES_LAT;
  localparam int unsigned GROUPS = 8;

  // Groups in flight on the AES lanes and lines waiting for their B
  int unsigned groups_open;
  int unsigned writes_open;
  logic        running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_open <= 0;
      writes_open <= 0;
      running     <= 1'b0;
    end else begin
      groups_open <= groups_open + ((aes.req_valid && aes.req_ready) ? 1 : 0)
          - (aes.rsp_valid ? 1 : 0);
      writes_open <= writes_open + ((dram.w_valid && dram.w_ready) ? 1 : 0)
          - (dram.b_valid ? 1 : 0);
      if (build.start) begin
        running <= 1'b1;
      end else if (build.done) begin
        running <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Build handshake
  a_start_idle :
  assert property (build.start |-> !running);
  a_done_running :
  assert property (build.done |-> running);
  a_done_pulse :
  assert property (build.done |=> !build.done);
  a_done_drained :
  assert property (build.done |-> writes_open == 0 && groups_open == 0);

  // Invalidation: held until done, nothing issued while it runs
  a_inval_held :
  assert property (inval.req && !inval.done |=> inval.req);
  a_inval_drop :
  assert property (inval.done |=> !inval.req);
  a_inval_quiet :
  assert property (inval.req |-> !aes.req_valid && !ghash.req_valid && !dram.w_valid);
  a_inval_running :
  assert property (inval.req |-> running);

  // Requests are held until taken
  a_aes_held :
  assert property (aes.req_valid && !aes.req_ready |=> aes.req_valid && $stable(aes.req_data));
  a_ghash_held :
  assert property (ghash.req_valid && !ghash.req_ready |=> ghash.req_valid);
  a_dram_held :
  assert property (dram.w_valid && !dram.w_ready |=> dram.w_valid && $stable(
      {dram.w_line, dram.w_data}
  ));

  // Internal key, encryption, room for every result
  a_aes_key :
  assert property (aes.req_valid |-> aes.req_internal && aes.req_key_sel == SME_KSEL_ENC);
  a_aes_room :
  assert property (groups_open <= GROUPS);
  a_aes_result :
  assert property (aes.rsp_valid |-> groups_open != 0);
  a_aes_latency :
  assert property (aes.req_valid && aes.req_ready |-> ##AES_LAT aes.rsp_valid);

  // Whole lines only, and every B belongs to a write
  a_dram_line :
  assert property (dram.w_valid |-> dram.w_strb == '1 && !dram.w_poison);
  a_dram_no_read :
  assert property (!dram.ar_valid);
  a_dram_b :
  assert property (dram.b_valid |-> writes_open != 0);

endmodule

bind sme_rekey sme_rekey_chk u_rekey_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .build(build),
    .inval(inval),
    .aes  (aes),
    .ghash(ghash),
    .dram (dram)
);
