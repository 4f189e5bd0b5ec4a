// Key table of the engine. The key port stages a data key and a tweak key, and a commit or
// zeroize first holds that key ID at the slave port until its requests have drained, then
// writes the RAMs (and for GCM the powers of H, with H taken from the mask lane) and the
// mode table. After reset every RAM entry is cleared before run rises.
module sme_keys
  import sme_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128
) (
    input logic clk,
    input logic rst_n,

    // Key port
    input  logic                   kp_valid,
    output logic                   kp_ready,
    input  logic [            2:0] kp_cmd,
    input  logic [SME_KEYID_W-1:0] kp_keyid,
    input  logic [            1:0] kp_mode,
    input  logic [  SME_KEY_W-1:0] kp_key,
    output logic                   kp_rsp_valid,
    output logic [            2:0] kp_rsp_status,

    sme_run_if.src     run,
    sme_cfg_if.dst     cfg,
    sme_keyctl_if.keys keyctl,
    sme_keyst_if.keys  keyst,
    sme_keyrd_if.owner keyrd_data,
    sme_keyrd_if.owner keyrd_mask,
    sme_hpow_if.owner  hpow,
    sme_aes_if.client  aes
);

  localparam int unsigned KIDX_W = $clog2(NUM_KEYS);
  localparam int unsigned HPOW_W = SME_HPOW_N * SME_BLOCK_W;
  localparam int unsigned POWER_IDX_W = $clog2(SME_HPOW_N);
  // Cycles between raising the hold and sampling the busy flags
  localparam int unsigned HOLD_SETTLE = 2;

  // An internal-key commit waits this long before it trusts the cache's idle flag, which
  // covers a prefetch started just before the prefetch gate saw the commit pending
  localparam int unsigned INTERNAL_SETTLE = 6;
  localparam int unsigned SETTLE_W = $clog2(INTERNAL_SETTLE + 1);

  typedef enum logic [2:0] {
    KEYS_CLEAR,
    KEYS_IDLE,
    KEYS_DRAIN,
    KEYS_WRITE,
    KEYS_H_REQ,
    KEYS_H_WAIT,
    KEYS_POWERS,
    KEYS_DONE
  } sme_keys_state_e;

  sme_keys_state_e                   state;
  logic                              run_q;
  logic            [     KIDX_W-1:0] clear_idx;
  sme_mode_e                         mode_q              [  NUM_KEYS];

  // Staging and internal key
  sme_key_t                          staged_data;
  sme_key_t                          staged_tweak;
  logic                              data_staged;
  logic                              tweak_staged;
  sme_key_t                          internal_key;
  logic            [     HPOW_W-1:0] internal_hpow;

  // Command in progress
  sme_keyid_t                        cmd_keyid;
  sme_mode_e                         cmd_mode;
  logic                              cmd_internal;
  logic                              cmd_commit;
  logic                              cmd_refused;
  logic                              hold_q;
  logic            [   SETTLE_W-1:0] settle_count;
  sme_block_t                        powers              [SME_HPOW_N];
  logic            [POWER_IDX_W-1:0] power_idx;

  // Command decode
  sme_key_cmd_e                      cmd;
  sme_mode_e                         req_mode;
  logic                              accept;
  logic                              keyid_ok;
  logic                              gcm_in_use;
  logic                              gcm_pending;
  logic                              internal_busy;
  logic                              internal_fresh_q;
  logic                              internal_refused;
  logic                              gcm_unbuilt;
  logic                              gcm_late;
  logic                              internal_late;
  logic                              staged_ok;
  sme_key_status_e                   commit_status;
  logic                              rsp_valid_q;
  sme_key_status_e                   rsp_status_q;

  // Registered key state, each worked out from the next state of the command
  logic                              ready_q;
  logic                              apply_q;
  logic                              internal_pending_q;
  logic                              internal_commit_q;
  logic                              gcm_any_q;
  logic                              fresh_q;
  logic                              gcm_in_use_next;
  logic                              gcm_pending_next;
  logic                              internal_busy_next;
  logic                              internal_fresh_next;
  logic                              to_drain;
  logic                              mode_write;

  // Helpers and RAM write port
  logic                              expand_start;
  logic                              expand_done;
  sme_key_t                          dec_key;
  logic                              mul_start;
  logic                              mul_done;
  sme_block_t                        mul_a;
  sme_block_t                        mul_b;
  sme_block_t                        mul_product;
  logic                              finish_clear;
  logic                              key_wr_en;
  logic            [     KIDX_W-1:0] key_wr_addr;
  logic                              use_data_key;
  logic                              use_tweak_key;
  sme_key_t                          wr_data_key;
  sme_key_t                          wr_dec_key;
  sme_key_t                          wr_tweak_key;
  logic                              hpow_wr_en;
  logic            [     HPOW_W-1:0] hpow_wr_data;
  logic            [     HPOW_W-1:0] hpow_ram_data;
  logic                              hpow_lookup;
  logic                              hpow_in_range;
  logic                              hpow_in_range_q;
  logic                              hpow_internal_q;
  logic                              hpow_read_q;
  logic            [     HPOW_W-1:0] hpow_q;

  // Command checks
  assign cmd      = sme_key_cmd_e'(kp_cmd);
  assign req_mode = sme_mode_e'(kp_mode);

  if (NUM_KEYS == SME_MAX_KEYS) begin : g_full_range
    assign keyid_ok      = 1'b1;
    assign hpow_in_range = 1'b1;
  end else begin : g_part_range
    assign keyid_ok      = (kp_keyid < SME_KEYID_W'(NUM_KEYS));
    assign hpow_in_range = (hpow.keyid < SME_KEYID_W'(NUM_KEYS));
  end

  always_comb begin
    case (req_mode)
      SME_MODE_XTS: staged_ok = data_staged && tweak_staged;
      SME_MODE_GCM: staged_ok = data_staged;
      default:      staged_ok = 1'b1;
    endcase
  end

  // A build that starts in this clock counts as running, so neither a new internal key
  // nor a GCM key can slip in under it
  assign gcm_unbuilt = !cfg.cfg.built || cfg.cfg.building || keyst.build_start;
  assign internal_refused = gcm_in_use || cfg.cfg.building || keyst.build_start;
  assign gcm_late = (cmd_mode == SME_MODE_GCM) && cmd_commit && gcm_unbuilt;
  assign internal_late = cfg.cfg.building || keyst.build_start;

  // Internal key swap under a live tree
  always_comb begin
    gcm_in_use = 1'b0;
    for (int key = 0; key < NUM_KEYS; key++) begin
      gcm_in_use |= (mode_q[key] == SME_MODE_GCM);
    end
  end

  always_comb begin
    if (!keyid_ok) begin
      commit_status = SME_KSTAT_BAD_KEYID;
    end else if (req_mode == SME_MODE_OFF) begin
      commit_status = SME_KSTAT_BAD_CMD;
    end else if (!staged_ok) begin
      commit_status = SME_KSTAT_NOT_STAGED;
    end else if ((req_mode == SME_MODE_GCM) && gcm_unbuilt) begin
      commit_status = SME_KSTAT_NOT_BUILT;
    end else begin
      commit_status = SME_KSTAT_OK;
    end
  end

  // Readys and valids are masked in reset because the first reset edge has not yet
  // cleared the flops behind them
  assign kp_ready = rst_n && ready_q;
  assign kp_rsp_valid = rst_n && rsp_valid_q;
  assign kp_rsp_status = rsp_status_q;
  assign accept = kp_valid && kp_ready;

  always_comb begin
    to_drain = 1'b0;
    if (accept) begin
      case (cmd)
        SME_KCMD_COMMIT:          to_drain = (commit_status == SME_KSTAT_OK);
        SME_KCMD_COMMIT_INTERNAL: to_drain = data_staged && !internal_refused;
        SME_KCMD_ZEROIZE:         to_drain = keyid_ok;
        default:                  to_drain = 1'b0;
      endcase
    end
  end

  assign expand_start = accept && (cmd == SME_KCMD_COMMIT) && (commit_status == SME_KSTAT_OK)
      && (req_mode inside {SME_MODE_XTS, SME_MODE_GCM});
  assign finish_clear = (state == KEYS_DONE);

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state         <= KEYS_CLEAR;
      run_q         <= 1'b0;
      clear_idx     <= '0;
      staged_data   <= '0;
      staged_tweak  <= '0;
      data_staged   <= 1'b0;
      tweak_staged  <= 1'b0;
      internal_key  <= '0;
      internal_hpow <= '0;
      cmd_keyid     <= '0;
      cmd_mode      <= SME_MODE_OFF;
      cmd_internal  <= 1'b0;
      cmd_commit    <= 1'b0;
      cmd_refused   <= 1'b0;
      hold_q        <= 1'b0;
      settle_count  <= '0;
      power_idx     <= '0;
      rsp_valid_q   <= 1'b0;
      rsp_status_q  <= SME_KSTAT_OK;
      for (int power = 0; power < SME_HPOW_N; power++) begin
        powers[power] <= '0;
      end
      for (int key = 0; key < NUM_KEYS; key++) begin
        mode_q[key] <= SME_MODE_OFF;
      end
    end else begin
      rsp_valid_q <= 1'b0;

      unique case (state)
        KEYS_CLEAR: begin
          clear_idx <= clear_idx + 1'b1;
          if (clear_idx == KIDX_W'(NUM_KEYS - 1)) begin
            state <= KEYS_IDLE;
            run_q <= 1'b1;
          end
        end

        KEYS_IDLE: begin
          if (accept) begin
            rsp_valid_q  <= 1'b1;
            rsp_status_q <= SME_KSTAT_OK;
            cmd_keyid    <= kp_keyid;
            cmd_internal <= 1'b0;
            cmd_commit   <= 1'b0;
            cmd_refused  <= 1'b0;
            settle_count <= '0;

            case (cmd)
              SME_KCMD_LOAD_DATA: begin
                staged_data <= kp_key;
                data_staged <= 1'b1;
              end

              SME_KCMD_LOAD_TWEAK: begin
                staged_tweak <= kp_key;
                tweak_staged <= 1'b1;
              end

              SME_KCMD_COMMIT: begin
                cmd_mode   <= req_mode;
                cmd_commit <= 1'b1;
                if (commit_status == SME_KSTAT_OK) begin
                  rsp_valid_q <= 1'b0;
                  hold_q      <= 1'b1;
                  state       <= KEYS_DRAIN;
                end else begin
                  rsp_status_q <= commit_status;
                  staged_data  <= '0;
                  staged_tweak <= '0;
                  data_staged  <= 1'b0;
                  tweak_staged <= 1'b0;
                end
              end

              SME_KCMD_COMMIT_INTERNAL: begin
                cmd_mode     <= SME_MODE_GCM;
                cmd_commit   <= 1'b1;
                cmd_internal <= 1'b1;
                if (data_staged && !internal_refused) begin
                  rsp_valid_q <= 1'b0;
                  state       <= KEYS_DRAIN;
                end else begin
                  rsp_status_q <= data_staged ? SME_KSTAT_IN_USE : SME_KSTAT_NOT_STAGED;
                  staged_data  <= '0;
                  staged_tweak <= '0;
                  data_staged  <= 1'b0;
                  tweak_staged <= 1'b0;
                end
              end

              SME_KCMD_ZEROIZE: begin
                cmd_mode <= SME_MODE_OFF;
                if (keyid_ok) begin
                  rsp_valid_q <= 1'b0;
                  hold_q      <= 1'b1;
                  state       <= KEYS_DRAIN;
                end else begin
                  rsp_status_q <= SME_KSTAT_BAD_KEYID;
                end
              end

              default: begin
                rsp_status_q <= SME_KSTAT_BAD_CMD;
              end
            endcase
          end
        end

        // The registers decide a region write from key state a clock old, so a commit
        // taken meanwhile checks the region again before it writes anything. The key
        // expansion and the internal settle wait keep this check well after such a write.
        KEYS_DRAIN: begin
          if (cmd_internal) begin
            if (settle_count != SETTLE_W'(INTERNAL_SETTLE)) begin
              settle_count <= settle_count + 1'b1;
            end else if (internal_late) begin
              cmd_refused <= 1'b1;
              state       <= KEYS_DONE;
            end else if (!keyctl.meta_busy) begin
              internal_key <= staged_data;
              state <= KEYS_H_REQ;
            end
          end else if (settle_count != SETTLE_W'(HOLD_SETTLE)) begin
            settle_count <= settle_count + 1'b1;
          end else if (!keyctl.in_busy && !keyctl.trk_busy && expand_done) begin
            cmd_refused <= gcm_late;
            state       <= gcm_late ? KEYS_DONE : KEYS_WRITE;
          end
        end

        KEYS_WRITE: begin
          state <= (cmd_mode == SME_MODE_GCM) ? KEYS_H_REQ : KEYS_DONE;
        end

        KEYS_H_REQ: begin
          if (aes.req_ready) begin
            state <= KEYS_H_WAIT;
          end
        end

        KEYS_H_WAIT: begin
          if (aes.rsp_valid) begin
            powers[0] <= aes.rsp_data[SME_BLOCK_W-1:0];
            power_idx <= POWER_IDX_W'(1);
            state     <= KEYS_POWERS;
          end
        end

        KEYS_POWERS: begin
          if (mul_done) begin
            powers[power_idx] <= mul_product;
            power_idx         <= power_idx + 1'b1;
            if (power_idx == POWER_IDX_W'(SME_HPOW_N - 1)) begin
              state <= KEYS_DONE;
            end
          end
        end

        KEYS_DONE: begin
          if (cmd_refused) begin
            rsp_status_q <= cmd_internal ? SME_KSTAT_IN_USE : SME_KSTAT_NOT_BUILT;
          end else if (cmd_internal) begin
            for (int power = 0; power < SME_HPOW_N; power++) begin
              internal_hpow[power*SME_BLOCK_W+:SME_BLOCK_W] <= powers[power];
            end
          end else begin
            mode_q[cmd_keyid[KIDX_W-1:0]] <= cmd_mode;
          end
          if (cmd_commit) begin
            staged_data  <= '0;
            staged_tweak <= '0;
            data_staged  <= 1'b0;
            tweak_staged <= 1'b0;
          end
          for (int power = 0; power < SME_HPOW_N; power++) begin
            powers[power] <= '0;
          end
          hold_q      <= 1'b0;
          rsp_valid_q <= 1'b1;
          state       <= KEYS_IDLE;
          if (!cmd_refused) begin
            rsp_status_q <= SME_KSTAT_OK;
          end
        end
      endcase
    end
  end

  // Key port ready and the hold flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q            <= 1'b0;
      apply_q            <= 1'b0;
      internal_pending_q <= 1'b0;
      internal_commit_q  <= 1'b0;
    end else begin
      if (((state == KEYS_CLEAR) && (clear_idx == KIDX_W'(NUM_KEYS - 1)))
          || (state == KEYS_DONE)) begin
        ready_q <= 1'b1;
      end else if (to_drain) begin
        ready_q <= 1'b0;
      end

      if ((state == KEYS_DRAIN) && !cmd_internal && (settle_count == SETTLE_W'(HOLD_SETTLE))
          && !keyctl.in_busy && !keyctl.trk_busy && expand_done) begin
        apply_q <= 1'b1;
      end else if (state == KEYS_DONE) begin
        apply_q <= 1'b0;
      end

      if (to_drain && (cmd == SME_KCMD_COMMIT_INTERNAL)) begin
        internal_pending_q <= 1'b1;
      end else if ((state == KEYS_DRAIN) && (settle_count == SETTLE_W'(INTERNAL_SETTLE))
          && (internal_late || !keyctl.meta_busy)) begin
        internal_pending_q <= 1'b0;
      end

      internal_commit_q <= (state == KEYS_POWERS) && mul_done && cmd_internal
          && (power_idx == POWER_IDX_W'(SME_HPOW_N - 1));
    end
  end

  // Decryption start key
  sme_keys_expand u_expand (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (expand_start),
      .clear  (finish_clear),
      .key    (staged_data),
      .done   (expand_done),
      .dec_key(dec_key)
  );

  // Powers of H, each the previous one times H
  assign mul_start = ((state == KEYS_H_WAIT) && aes.rsp_valid)
      || ((state == KEYS_POWERS) && mul_done && (power_idx != POWER_IDX_W'(SME_HPOW_N - 1)));
  assign mul_a = (state == KEYS_H_WAIT) ? aes.rsp_data[SME_BLOCK_W-1:0] : mul_product;
  assign mul_b = (state == KEYS_H_WAIT) ? aes.rsp_data[SME_BLOCK_W-1:0] : powers[0];

  sme_keys_gfmul u_gfmul (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (mul_start),
      .clear  (finish_clear),
      .a      (mul_a),
      .b      (mul_b),
      .done   (mul_done),
      .product(mul_product)
  );

  // H request on the mask lane
  assign aes.req_valid    = (state == KEYS_H_REQ);
  assign aes.req_keyid    = cmd_keyid;
  assign aes.req_internal = cmd_internal;
  assign aes.req_key_sel  = SME_KSEL_ENC;
  assign aes.req_data     = '0;
  assign aes.req_tag      = '0;

  // Key RAM writes, zeros while clearing and for halves the mode leaves unused
  assign use_data_key     = (state == KEYS_WRITE) && (cmd_mode inside {SME_MODE_XTS, SME_MODE_GCM});
  assign use_tweak_key    = (state == KEYS_WRITE) && (cmd_mode == SME_MODE_XTS);
  assign key_wr_en        = (state == KEYS_CLEAR) || (state == KEYS_WRITE);
  assign key_wr_addr      = (state == KEYS_CLEAR) ? clear_idx : cmd_keyid[KIDX_W-1:0];
  assign wr_data_key      = use_data_key ? staged_data : '0;
  assign wr_dec_key       = use_data_key ? dec_key : '0;
  assign wr_tweak_key     = use_tweak_key ? staged_tweak : '0;

  sme_keys_rdport #(
      .NUM_KEYS(NUM_KEYS)
  ) u_data_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (key_wr_en),
      .wr_addr     (key_wr_addr),
      .wr_data_key (wr_data_key),
      .wr_dec_key  (wr_dec_key),
      .wr_tweak_key(wr_tweak_key),
      .internal_key(internal_key),
      .rd          (keyrd_data)
  );

  sme_keys_rdport #(
      .NUM_KEYS(NUM_KEYS)
  ) u_mask_port (
      .clk         (clk),
      .rst_n       (rst_n),
      .wr_en       (key_wr_en),
      .wr_addr     (key_wr_addr),
      .wr_data_key (wr_data_key),
      .wr_dec_key  (wr_dec_key),
      .wr_tweak_key(wr_tweak_key),
      .internal_key(internal_key),
      .rd          (keyrd_mask)
  );

  // H powers, written when a command finishes. The powers register is zero unless GCM filled it.
  assign hpow_wr_en = (state == KEYS_CLEAR) || ((state == KEYS_DONE) && !cmd_internal && !cmd_refused);
  for (genvar power = 0; power < SME_HPOW_N; power++) begin : g_hpow_wr
    assign hpow_wr_data[power*SME_BLOCK_W+:SME_BLOCK_W] = powers[power];
  end

  assign hpow_lookup = hpow.valid && !hpow.internal && hpow_in_range;

  sme_ram_1r1w #(
      .DEPTH(NUM_KEYS),
      .WIDTH(HPOW_W)
  ) u_hpow_ram (
      .clk    (clk),
      .wr_en  (hpow_wr_en),
      .wr_addr(key_wr_addr),
      .wr_data(hpow_wr_data),
      .rd_en  (hpow_lookup),
      .rd_addr(hpow.keyid[KIDX_W-1:0]),
      .rd_data(hpow_ram_data)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hpow_in_range_q <= 1'b0;
      hpow_internal_q <= 1'b0;
      hpow_read_q     <= 1'b0;
    end else begin
      hpow_read_q <= hpow.valid;
      if (hpow.valid) begin
        hpow_in_range_q <= hpow_in_range;
        hpow_internal_q <= hpow.internal;
      end
    end
  end

  // The powers leave from a register of their own, a clock after the RAM
  always_ff @(posedge clk) begin
    if (hpow_read_q) begin
      if (hpow_internal_q) begin
        hpow_q <= internal_hpow;
      end else if (hpow_in_range_q) begin
        hpow_q <= hpow_ram_data;
      end else begin
        hpow_q <= '0;
      end
    end
  end

  assign hpow.hpow = hpow_q;

  // Key state for region builds. A GCM commit in progress already counts as a GCM key ID,
  // and the internal key is not fresh while its own commit is still expanding.
  assign gcm_pending = cmd_commit && !cmd_internal && (cmd_mode == SME_MODE_GCM)
      && !(state inside {KEYS_CLEAR, KEYS_IDLE});
  assign internal_busy = cmd_internal && !(state inside {KEYS_CLEAR, KEYS_IDLE});

  assign mode_write = (state == KEYS_DONE) && !cmd_internal && !cmd_refused;
  assign internal_fresh_next = ((state == KEYS_DONE) && cmd_internal && !cmd_refused)
      || (internal_fresh_q && !keyst.build_start);
  assign internal_busy_next = (to_drain && (cmd == SME_KCMD_COMMIT_INTERNAL))
      || (internal_busy && (state != KEYS_DONE));
  assign gcm_pending_next = (to_drain && (cmd == SME_KCMD_COMMIT) && (req_mode == SME_MODE_GCM))
      || (gcm_pending && (state != KEYS_DONE));

  always_comb begin
    gcm_in_use_next = 1'b0;
    for (int key = 0; key < NUM_KEYS; key++) begin
      if (mode_write && (cmd_keyid[KIDX_W-1:0] == KIDX_W'(key))) begin
        gcm_in_use_next |= (cmd_mode == SME_MODE_GCM);
      end else begin
        gcm_in_use_next |= (mode_q[key] == SME_MODE_GCM);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      internal_fresh_q <= 1'b0;
      fresh_q          <= 1'b0;
      gcm_any_q        <= 1'b0;
    end else begin
      internal_fresh_q <= internal_fresh_next;
      fresh_q          <= internal_fresh_next && !internal_busy_next;
      gcm_any_q        <= gcm_in_use_next || gcm_pending_next;
    end
  end

  assign keyst.internal_fresh    = fresh_q;
  assign keyst.gcm_any           = gcm_any_q;
  assign keyst.internal_commit   = internal_commit_q;

  // Control outputs
  assign run.run                 = run_q;
  assign keyctl.hold_valid       = hold_q;
  assign keyctl.internal_pending = internal_pending_q;
  assign keyctl.hold_keyid       = cmd_keyid;
  assign keyctl.hold_apply       = apply_q;
  for (genvar key = 0; key < NUM_KEYS; key++) begin : g_mode
    assign keyctl.mode[key] = mode_q[key];
  end

endmodule
