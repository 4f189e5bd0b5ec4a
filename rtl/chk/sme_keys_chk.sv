// Assertions bound into sme_keys
module sme_keys_chk
  import sme_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128
) (
    input logic       clk,
    input logic       rst_n,
    input logic       kp_valid,
    input logic       kp_ready,
    input logic       kp_rsp_valid,
    input logic [2:0] kp_rsp_status,
    input logic       key_wr_en,
    input logic       clearing,

    sme_run_if.src     run,
    sme_keyctl_if.keys keyctl,
    sme_keyst_if.keys  keyst,
    sme_aes_if.client  aes
);

  // Reset clear, with one cycle for the first reset edge and one for run to register
  localparam int unsigned START_MAX = NUM_KEYS + 2;
  localparam int unsigned START_W = $clog2(START_MAX + 2);
  localparam int unsigned SETTLE = 2;

  logic               accept;
  logic               command_open;
  logic               aes_open;
  logic               drained;
  logic [        2:0] hold_age;
  logic [START_W-1:0] since_reset;

  assign accept = kp_valid && kp_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      command_open <= 1'b0;
      aes_open     <= 1'b0;
      drained      <= 1'b0;
      hold_age     <= '0;
      since_reset  <= '0;
    end else begin
      if (accept) begin
        command_open <= 1'b1;
      end else if (kp_rsp_valid) begin
        command_open <= 1'b0;
      end

      if (aes.req_valid && aes.req_ready) begin
        aes_open <= 1'b1;
      end else if (aes.rsp_valid) begin
        aes_open <= 1'b0;
      end

      // Drain seen: hold up for the settle time, then both busy flags low together
      if (!keyctl.hold_valid) begin
        hold_age <= '0;
        drained  <= 1'b0;
      end else begin
        if (hold_age != 3'(SETTLE)) begin
          hold_age <= hold_age + 1'b1;
        end else if (!keyctl.in_busy && !keyctl.trk_busy) begin
          drained <= 1'b1;
        end
      end

      if (!run.run && (since_reset != '1)) begin
        since_reset <= since_reset + 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  // Reset, checked without the disable because the masking is what we want to see
  a_reset_quiet :
  assert property (!rst_n |-> !kp_ready && !kp_rsp_valid);

  default disable iff (!rst_n); a_known :
  assert property (!$isunknown(
      {kp_ready, kp_rsp_valid, run.run, keyctl.hold_valid, aes.req_valid}
  ));

  // Start-up
  a_ready_needs_run :
  assert property (!run.run |-> !kp_ready);
  a_run_stays :
  assert property (run.run |=> run.run);
  a_start_time :
  assert property (!run.run |-> since_reset <= START_W'(START_MAX));

  // One response per accepted command
  a_rsp_after_accept :
  assert property (kp_rsp_valid |-> command_open);
  a_one_command :
  assert property (accept |-> !command_open || kp_rsp_valid);
  a_rsp_known :
  assert property (kp_rsp_valid |-> !$isunknown(
      kp_rsp_status
  ) && (kp_rsp_status <= 3'(SME_KSTAT_IN_USE)));
  a_idle_when_ready :
  assert property (kp_ready |-> !keyctl.hold_valid && !aes_open && !aes.req_valid);

  // Hold
  a_hold_keyid_stable :
  assert property (keyctl.hold_valid |=> !keyctl.hold_valid || $stable(keyctl.hold_keyid));
  if (NUM_KEYS < SME_MAX_KEYS) begin : g_hold_range
    a_hold_in_range :
    assert property (keyctl.hold_valid |-> keyctl.hold_keyid < SME_KEYID_W'(NUM_KEYS));
  end
  a_hold_ends_with_rsp :
  assert property ($past(rst_n) && $fell(keyctl.hold_valid) |-> kp_rsp_valid);
  a_write_after_drain :
  assert property (key_wr_en && !clearing |-> keyctl.hold_valid && drained);
  a_clear_before_run :
  assert property (clearing |-> !run.run);

  // Mode table changes only under a hold of that key ID
  for (genvar key = 0; key < NUM_KEYS; key++) begin : g_mode
    sme_mode_e mode;
    sme_mode_e mode_before;
    logic      held_before;

    assign mode = keyctl.mode[key];

    always_ff @(posedge clk) begin
      mode_before <= mode;
      held_before <= keyctl.hold_valid && (keyctl.hold_keyid == SME_KEYID_W'(key));
    end

    a_mode_under_hold :
    assert property ($past(rst_n) && (mode != mode_before) |-> held_before);
  end

  // Key state for region builds
  logic gcm_mode_any;

  always_comb begin
    gcm_mode_any = 1'b0;
    for (int key = 0; key < NUM_KEYS; key++) begin
      gcm_mode_any |= (keyctl.mode[key] == SME_MODE_GCM);
    end
  end

  a_gcm_any :
  assert property (gcm_mode_any |-> keyst.gcm_any);
  a_gcm_any_busy :
  assert property (keyst.gcm_any && !gcm_mode_any |-> command_open);
  a_internal_commit_rsp :
  assert property (keyst.internal_commit |=> kp_rsp_valid && kp_rsp_status == 3'(SME_KSTAT_OK));
  a_internal_commit_fresh :
  assert property (keyst.internal_commit |=> keyst.internal_fresh);
  a_build_uses_key :
  assert property (keyst.build_start |=> !keyst.internal_fresh);
  a_fresh_idle :
  assert property (keyst.internal_fresh |-> !keyst.internal_commit);

  // Mask lane request
  a_aes_hold :
  assert property (aes.req_valid && !aes.req_ready |=> aes.req_valid && $stable(
      aes.req_keyid
  ) && $stable(
      aes.req_internal
  ));
  a_aes_enc :
  assert property (aes.req_valid |-> aes.req_key_sel == SME_KSEL_ENC && aes.req_data == '0);
  a_aes_one :
  assert property (aes.req_valid |-> !aes_open);
  a_aes_rsp :
  assert property (aes.rsp_valid |-> aes_open && (aes.rsp_tag == '0));

endmodule

bind sme_keys sme_keys_chk #(
    .NUM_KEYS(NUM_KEYS)
) u_keys_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .kp_valid     (kp_valid),
    .kp_ready     (kp_ready),
    .kp_rsp_valid (kp_rsp_valid),
    .kp_rsp_status(kp_rsp_status),
    .key_wr_en    (key_wr_en),
    .clearing     (state == KEYS_CLEAR),
    .run          (run),
    .keyctl       (keyctl),
    .keyst        (keyst),
    .aes          (aes)
);
