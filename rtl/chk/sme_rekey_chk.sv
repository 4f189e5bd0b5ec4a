// Assertions bound into sme_rekey
module sme_rekey_chk
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_build_if.rekey  build,
    sme_inval_if.rekey  inval,
    sme_keyctl_if.rekey keyctl,
    sme_rekey_if.rekey  trk,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_dram_if.client  dram,
    sme_meta_if.trk     meta,

    input logic page_start,
    input logic page_active,
    input logic page_finish,
    input logic build_idle
);

  localparam int unsigned AES_LAT = SME_AES_LAT;
  localparam int unsigned GROUPS = 8;
  localparam int unsigned IV_WINDOW = 64;
  localparam int unsigned TAG_TOP = aes.TAG_W - 1;
  localparam logic [1:0] GRANT_MASK = 2'd0;
  localparam logic [1:0] GRANT_OLD = 2'd1;
  localparam logic [1:0] GRANT_NEW = 2'd2;
  // A page grant's tag holds its kind right above its ring slot (one of eight)
  localparam int unsigned GRANT_LSB = 3;

  // IV of a counter block in bus byte order, the first twelve bytes
  function automatic logic [SME_IV_W-1:0] block_iv(logic [SME_BLOCK_W-1:0] block);
    logic [SME_IV_W-1:0] iv;
    for (int unsigned k = 0; k < SME_IV_W / 8; k++) begin
      iv[SME_IV_W-8-8*k+:8] = block[8*k+:8];
    end
    return iv;
  endfunction

  // Build groups in flight on the AES lanes and lines waiting for their B
  int unsigned groups_open;
  int unsigned writes_open;
  int unsigned page_writes_open;
  logic        running;
  logic        quiet_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      groups_open      <= 0;
      writes_open      <= 0;
      page_writes_open <= 0;
      running          <= 1'b0;
      quiet_seen       <= 1'b0;
    end else begin
      groups_open <= groups_open +
          ((aes.req_valid && aes.req_ready && !aes.req_tag[TAG_TOP]) ? 1 : 0)
          - ((aes.rsp_valid && !aes.rsp_tag[TAG_TOP]) ? 1 : 0);
      page_writes_open <= page_writes_open +
          ((dram.w_valid && dram.w_ready && dram.w_idx[SME_DRAM_IDX_W-1]) ? 1 : 0)
          - ((dram.b_valid && dram.b_idx[SME_DRAM_IDX_W-1]) ? 1 : 0);
      if (page_start) begin
        quiet_seen <= 1'b0;
      end else if (trk.drain_valid && trk.quiet) begin
        quiet_seen <= 1'b1;
      end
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
  assert property (inval.req |-> !aes.req_valid && !ghash.req_valid && !dram.w_valid &&
      !page_active);
  a_inval_running :
  assert property (inval.req |-> running);

  // Requests are held until taken
  a_aes_held :
  assert property (aes.req_valid && !aes.req_ready |=> aes.req_valid && $stable(
      {aes.req_data, aes.req_keyid, aes.req_tag}
  ));
  a_ghash_held :
  assert property (ghash.req_valid && !ghash.req_ready |=> ghash.req_valid);
  a_dram_held :
  assert property (dram.w_valid && !dram.w_ready |=> dram.w_valid && $stable(
      {dram.w_line, dram.w_data}
  ));

  // Internal key for the build, data keys for pages, encryption, room for every result
  a_aes_key :
  assert property (aes.req_valid |-> aes.req_internal == !page_active &&
      aes.req_key_sel == SME_KSEL_ENC && aes.req_tag[TAG_TOP] == page_active);
  a_aes_room :
  assert property (groups_open <= GROUPS);
  a_aes_result :
  assert property (aes.rsp_valid && !aes.rsp_tag[TAG_TOP] |-> groups_open != 0);
  a_aes_latency :
  assert property (aes.req_valid && aes.req_ready |-> ##AES_LAT aes.rsp_valid);

  // Whole lines only, and every B belongs to a write
  a_dram_line :
  assert property (dram.w_valid |-> dram.w_strb == '1 && !dram.w_poison);
  a_dram_read_page :
  assert property (dram.ar_valid |-> page_active && dram.ar_idx[SME_DRAM_IDX_W-1]);
  a_dram_b :
  assert property (dram.b_valid |-> writes_open != 0);

  // Pages: one at a time, never beside a build or a key being applied, released only
  // after the tracker reported the page quiet and every line write has its B
  a_page_start :
  assert property (page_start |-> !page_active && build_idle && !keyctl.hold_apply &&
      trk.page_valid != '0);
  a_page_no_build :
  assert property (page_active |-> build_idle);
  a_page_release :
  assert property (page_finish |-> quiet_seen && page_writes_open == 0);
  a_page_release_pulse :
  assert property (page_finish |=> !page_finish);
  a_page_busy :
  assert property (page_active |-> trk.page_valid != '0);

  // Every page line gets a fresh IV under major + 1 with minor 0: it is never one of the
  // last 64 used by the unit, and its major is one above the old pads' major
  typedef struct packed {
    sme_keyid_t keyid;
    logic [SME_IV_W-1:0] iv;
  } iv_use_t;

  iv_use_t                   iv_window       [IV_WINDOW];
  logic    [  IV_WINDOW-1:0] iv_window_valid;
  logic    [   SME_IV_W-1:0] iv_now;
  logic    [   SME_IV_W-1:0] iv_mask_new;
  logic    [SME_MAJOR_W-1:0] major_old_last;
  logic                      iv_grant_new;
  logic                      iv_repeat;

  assign iv_now = block_iv(aes.req_data[SME_BLOCK_W-1:0]);
  assign iv_mask_new = block_iv(aes.req_data[SME_BLOCK_W+:SME_BLOCK_W]);
  assign iv_grant_new = aes.req_valid && aes.req_ready && page_active &&
      (aes.req_tag[GRANT_LSB+:2] == GRANT_NEW);

  always_comb begin
    iv_repeat = 1'b0;
    for (int k = 0; k < IV_WINDOW; k++) begin
      if (iv_window_valid[k] && (iv_window[k] == {aes.req_keyid, iv_now})) begin
        iv_repeat = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      iv_window_valid <= '0;
    end else if (iv_grant_new) begin
      iv_window_valid <= {iv_window_valid[IV_WINDOW-2:0], 1'b1};
    end
  end

  always_ff @(posedge clk) begin
    if (iv_grant_new) begin
      iv_window[0] <= {aes.req_keyid, iv_now};
      for (int k = 1; k < IV_WINDOW; k++) begin
        iv_window[k] <= iv_window[k-1];
      end
    end
    if (aes.req_valid && aes.req_ready && page_active && (aes.req_tag[GRANT_LSB+:2] == GRANT_OLD)) begin
      major_old_last <= iv_now[4+SME_MINOR_W+:SME_MAJOR_W];
    end
  end

  a_page_iv_once :
  assert property (iv_grant_new |-> !iv_repeat);
  a_page_iv_minor :
  assert property (iv_grant_new |-> iv_now[4+:SME_MINOR_W] == '0);
  a_page_iv_major :
  assert property (iv_grant_new |-> iv_now[4+SME_MINOR_W+:SME_MAJOR_W] == major_old_last + 1'b1);

  // The new tag mask of a line is under its old major + 1 with minor 0
  a_page_iv_mask :
  assert property (aes.req_valid && page_active && (aes.req_tag[GRANT_LSB+:2] == GRANT_MASK) |->
      iv_mask_new == {iv_now[SME_IV_W-1-:SME_LINE_INDEX_W],
                      iv_now[4+SME_MINOR_W+:SME_MAJOR_W] + 1'b1, SME_MINOR_W'(0), 4'b0000});


  // Shadow of the page's fetch buffer and of both pad sets, each line found by the IV of
  // its counter blocks. A page line write must be the fetched ciphertext with the line's
  // own old and new pads, or the new pads alone for a line that was never fetched. A line
  // that failed must be zeros instead.
  localparam int unsigned LINES = SME_PAGE_LINES;
  localparam int unsigned LINE_IDX_W = SME_PAGE_LINES_LOG2;
  localparam int unsigned IV_LINE_LSB = SME_IV_W - SME_LINE_INDEX_W;

  typedef struct packed {
    logic                  valid;
    logic [1:0]            grant;
    logic [LINE_IDX_W-1:0] line;
  } pad_use_t;

  pad_use_t                   pad_pipe       [AES_LAT];
  pad_use_t                   pad_rsp;
  sme_data_t                  fetched        [  LINES];
  sme_data_t                  pads_old       [  LINES];
  sme_data_t                  pads_new       [  LINES];
  logic      [     LINES-1:0] fetched_valid;
  logic      [     LINES-1:0] pads_old_valid;
  logic      [     LINES-1:0] pads_new_valid;
  logic      [LINE_IDX_W-1:0] r_line;
  logic      [LINE_IDX_W-1:0] w_line;
  logic                       page_write;
  logic                       write_known;
  logic      [     LINES-1:0] line_written;

  assign r_line = dram.r_idx[LINE_IDX_W-1:0];
  assign w_line = dram.w_line[LINE_IDX_W-1:0];
  assign pad_rsp = pad_pipe[AES_LAT-1];
  assign page_write = dram.w_valid && dram.w_ready && dram.w_idx[SME_DRAM_IDX_W-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < AES_LAT; k++) begin
        pad_pipe[k].valid <= 1'b0;
      end
    end else begin
      pad_pipe[0].valid <= aes.req_valid && aes.req_ready && page_active &&
          (aes.req_tag[GRANT_LSB+:2] != '0);
      for (int k = 1; k < AES_LAT; k++) begin
        pad_pipe[k].valid <= pad_pipe[k-1].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    pad_pipe[0].grant <= aes.req_tag[GRANT_LSB+:2];
    pad_pipe[0].line  <= iv_now[IV_LINE_LSB+:LINE_IDX_W];
    for (int k = 1; k < AES_LAT; k++) begin
      pad_pipe[k].grant <= pad_pipe[k-1].grant;
      pad_pipe[k].line  <= pad_pipe[k-1].line;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetched_valid  <= '0;
      pads_old_valid <= '0;
      pads_new_valid <= '0;
    end else if (page_start) begin
      fetched_valid  <= '0;
      pads_old_valid <= '0;
      pads_new_valid <= '0;
    end else begin
      if (dram.r_valid) begin
        fetched_valid[r_line] <= 1'b1;
      end
      if (pad_rsp.valid && aes.rsp_valid) begin
        if (pad_rsp.grant == GRANT_OLD) begin
          pads_old_valid[pad_rsp.line] <= 1'b1;
        end else begin
          pads_new_valid[pad_rsp.line] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (dram.r_valid) begin
      fetched[r_line] <= dram.r_data;
    end
    if (pad_rsp.valid && aes.rsp_valid) begin
      if (pad_rsp.grant == GRANT_OLD) begin
        pads_old[pad_rsp.line] <= aes.rsp_data;
      end else begin
        pads_new[pad_rsp.line] <= aes.rsp_data;
      end
    end
  end

  // Failed lines, from what the page engine was told. Once the counter line fails, every
  // line does. A fetched line fails on controller poison or error, on a poisoned MAC fill,
  // a reserved slot bit, a key ID out of GCM mode or a failed tag check. A line that was
  // never fetched is fresh and can only fail with its counter line.
  localparam int unsigned NUM_KEYS = keyctl.NUM_KEYS;
  localparam int unsigned HASH_ENTRY_TOP = ghash.ENTRY_W - 1;
  // A page GHASH entry holds its pass (0 check, 1 new tag) right above its ring slot
  localparam int unsigned HASH_PASS_BIT = 3;

  logic                                               ctr_failed;
  logic       [        LINES-1:0]                     fetch_bad;
  logic       [        LINES-1:0]                     slot_bad;
  logic       [        LINES-1:0]                     check_bad;
  sme_keyid_t                                         slot_key       [           LINES];
  logic       [   LINE_IDX_W-1:0]                     check_line     [1<<HASH_PASS_BIT];
  logic       [HASH_PASS_BIT-1:0]                     check_slot_req;
  logic       [HASH_PASS_BIT-1:0]                     check_slot_rsp;
  logic       [              1:0]                     mac_valid;
  logic       [              1:0][    LINE_IDX_W-1:0] mac_line;
  logic       [              1:0][SME_MAC_SLOT_W-1:0] mac_slot;
  logic       [              1:0]                     mac_fail;
  logic       [              1:0]                     mac_again;
  logic       [        LINES-1:0]                     mac_rd_out;
  logic                                               check_grant;
  logic                                               check_result;
  logic       [ SME_MAX_KEYS-1:0]                     keys_gcm;
  logic                                               key_gcm;
  logic                                               line_failed;

  assign check_slot_req = ghash.req_entry[HASH_PASS_BIT-1:0];
  assign check_slot_rsp = ghash.rsp_entry[HASH_PASS_BIT-1:0];
  assign check_grant = ghash.req_valid && ghash.req_ready && page_active &&
      ghash.req_entry[HASH_ENTRY_TOP] && !ghash.req_entry[HASH_PASS_BIT];
  assign check_result = ghash.rsp_valid && ghash.rsp_entry[HASH_ENTRY_TOP] &&
      !ghash.rsp_entry[HASH_PASS_BIT];

  // Slot reads of the page from both answer channels. A read handed back is sent again,
  // and a slot write's answer says nothing about the line's old slot.
  assign mac_valid = {meta.mac_ans_valid, meta.mac_rsp_valid};
  assign mac_line = {meta.mac_ans_entry[LINE_IDX_W-1:0], meta.mac_rsp_entry[LINE_IDX_W-1:0]};
  assign mac_slot = {meta.mac_ans_slot, meta.mac_rsp_slot};
  assign mac_fail = {meta.mac_ans_fail, meta.mac_rsp_fail};
  assign mac_again = {meta.mac_ans_again, meta.mac_rsp_again};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_rd_out <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (mac_valid[k]) mac_rd_out[mac_line[k]] <= 1'b0;
      end
      if (meta.mac_req_valid && meta.mac_req_ready && !meta.mac_req_write) begin
        mac_rd_out[meta.mac_req_entry[LINE_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

  a_page_slot_answer :
  assert property (meta.mac_rsp_valid && meta.mac_ans_valid |-> mac_line[0] != mac_line[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_failed   <= 1'b0;
      fetch_bad    <= '0;
      slot_bad     <= '0;
      check_bad    <= '0;
      line_written <= '0;
    end else if (page_start) begin
      ctr_failed   <= 1'b0;
      fetch_bad    <= '0;
      slot_bad     <= '0;
      check_bad    <= '0;
      line_written <= '0;
    end else begin
      if (meta.ctr_rsp_valid && !meta.ctr_rsp_entry[0] && !meta.ctr_rsp_again &&
          meta.ctr_rsp_fail) begin
        ctr_failed <= 1'b1;
      end
      if (meta.ctr_ans_valid && !meta.ctr_ans_entry[0] && !meta.ctr_ans_again &&
          meta.ctr_ans_fail) begin
        ctr_failed <= 1'b1;
      end
      if (dram.r_valid) begin
        fetch_bad[r_line] <= dram.r_poison || (dram.r_resp != SME_RESP_OKAY);
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (mac_valid[k] && !mac_again[k] && mac_rd_out[mac_line[k]]) begin
          slot_bad[mac_line[k]] <= mac_fail[k] || mac_slot[k][SME_MAC_RSVD_BIT];
        end
      end
      if (check_result) begin
        check_bad[check_line[check_slot_rsp]] <= !ghash.rsp_match;
      end
      if (page_write) begin
        line_written[w_line] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (mac_valid[k] && !mac_again[k] && mac_rd_out[mac_line[k]]) begin
        slot_key[mac_line[k]] <= mac_slot[k][SME_MAC_KEYID_LSB+:SME_KEYID_W];
      end
    end
    if (check_grant) begin
      check_line[check_slot_req] <= ghash.req_line[LINE_IDX_W-1:0];
    end
  end

  for (genvar key = 0; key < SME_MAX_KEYS; key++) begin : g_key_gcm
    if (key < NUM_KEYS) begin : g_key
      assign keys_gcm[key] = (keyctl.mode[key] == SME_MODE_GCM);
    end else begin : g_none
      assign keys_gcm[key] = 1'b0;
    end
  end
  assign key_gcm = keys_gcm[slot_key[w_line]];
  assign line_failed = ctr_failed || (fetched_valid[w_line] &&
      (fetch_bad[w_line] || slot_bad[w_line] || !key_gcm || check_bad[w_line]));

  always_comb begin
    write_known = 1'b0;
    if (line_failed) begin
      write_known = (dram.w_data == '0);
    end else if (pads_new_valid[w_line]) begin
      if (!fetched_valid[w_line]) begin
        write_known = (dram.w_data == pads_new[w_line]);
      end else if (pads_old_valid[w_line]) begin
        write_known = (dram.w_data == (fetched[w_line] ^ pads_old[w_line] ^ pads_new[w_line]));
      end
    end
  end

  a_page_write_line :
  assert property (page_write |-> page_active && dram.w_idx[LINE_IDX_W-1:0] == w_line &&
      !line_written[w_line]);
  a_page_write_data :
  assert property (page_write |-> write_known);

endmodule

bind sme_rekey sme_rekey_chk u_rekey_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .build      (build),
    .inval      (inval),
    .keyctl     (keyctl),
    .trk        (trk),
    .aes        (aes),
    .ghash      (ghash),
    .dram       (dram),
    .meta       (meta),
    .page_start (page_start),
    .page_active(page_active),
    .page_finish(page_finish),
    .build_idle (build_idle)
);
