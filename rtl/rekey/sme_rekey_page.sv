// Page re-encryption engine. Once the tracker reports the page quiet, it reads the counter
// line and the 63 MAC slots, fetches every line that has been written, and streams the
// lines in order through three AES grants each (tag masks, old pads, new pads) and two
// GHASH passes (check under the old counter, tag under the new one). A line that fails is
// written as zeros with a zero tag. The counter line then rolls to major + 1 with every
// minor 0, and the page is released once every line write has its B.
module sme_rekey_page
  import sme_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128,
    // A MAC write counts as taken at its answer instead of at the request handshake
    parameter bit MAC_WRITE_ACK = 1'b0
) (
    input logic clk,
    input logic rst_n,

    input logic [2:0] prot_size_sel,

    // Page from the queue: its overflowing line and that write's key ID
    input  logic                                            start,
    input  logic       [SME_LINE_W-SME_PAGE_LINES_LOG2-1:0] start_page,
    input  logic       [           SME_PAGE_LINES_LOG2-1:0] start_line,
    input  sme_keyid_t                                      start_keyid,
    output logic                                            active,
    output logic                                            done,

    // Drain handshake with the tracker
    output logic drain_valid,
    input  logic quiet,

    // Mode of each key ID
    input sme_mode_e mode[NUM_KEYS],

    // Failures to log, held until taken
    output logic           log_valid,
    input  logic           log_ready,
    output sme_log_class_e log_class,
    output sme_line_t      log_line,
    output sme_keyid_t     log_keyid,

    sme_meta_if.trk     meta,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_dram_if.client  dram
);

  localparam int unsigned LINES = SME_PAGE_LINES;
  localparam int unsigned LINE_IDX_W = SME_PAGE_LINES_LOG2;
  localparam int unsigned PTR_W = LINE_IDX_W + 1;
  localparam int unsigned PAGE_W = SME_LINE_W - LINE_IDX_W;
  localparam int unsigned RING = 8;
  localparam int unsigned RING_W = $clog2(RING);
  localparam int unsigned OCC_W = $clog2(RING + 1);
  localparam int unsigned COUNT_W = LINE_IDX_W + 1;
  localparam int unsigned INDEX_W = SME_LINE_INDEX_W;
  localparam int unsigned INDEX_LOW_W = SME_REGION_LOG2_MIN - SME_LINE_SIZE_LOG2;
  localparam int unsigned AES_TAG_W = aes.TAG_W;
  localparam int unsigned GH_ENTRY_W = ghash.ENTRY_W;
  localparam int unsigned META_ENTRY_W = meta.ENTRY_W;
  localparam int unsigned SETTLE = 3;

  typedef enum logic [3:0] {
    PAGE_IDLE,
    PAGE_SETTLE,
    PAGE_DRAIN,
    PAGE_CTR_REQ,
    PAGE_LINES,
    PAGE_ROLL_REQ,
    PAGE_ROLL_WAIT,
    PAGE_FLUSH,
    PAGE_WRERR,
    PAGE_DONE
  } sme_rekey_page_e;

  // What happens to a line
  typedef enum logic [2:0] {
    LINE_REENC,
    LINE_FRESH,
    LINE_BAD_TAG,
    LINE_BAD_KEY,
    LINE_POISON,
    LINE_RDERR,
    LINE_NO_SLOT
  } sme_line_kind_e;

  // AES grants of one line, in this order
  typedef enum logic [1:0] {
    GRANT_MASK = 2'd0,
    GRANT_OLD  = 2'd1,
    GRANT_NEW  = 2'd2
  } sme_grant_e;

  sme_rekey_page_e                                          state;
  logic            [        PAGE_W-1:0]                     page_q;
  logic            [    LINE_IDX_W-1:0]                     ovf_line_q;
  sme_keyid_t                                               ovf_keyid_q;
  logic            [               1:0]                     settle_q;

  // Counter line and MAC slots
  logic                                                     ctr_known_q;
  logic                                                     ctr_read_rsp;
  logic                                                     ctr_any_valid;
  logic                                                     ctr_any_roll;
  logic                                                     ctr_any_again;
  logic                                                     ctr_any_fail;
  sme_data_t                                                ctr_any_line;
  logic                                                     ctr_read_back;
  logic                                                     ctr_redo_q;
  logic                                                     roll_rsp;
  logic                                                     ctr_fail_q;
  logic            [   SME_MAJOR_W-1:0]                     major_q;
  logic            [   SME_MAJOR_W-1:0]                     major_new_q;
  logic            [   SME_MINOR_W-1:0]                     minor_q         [LINES];
  logic            [SME_MAC_SLOT_W-1:0]                     slot_q          [LINES];
  logic            [         LINES-1:0]                     slot_valid_q;
  logic            [         LINES-1:0]                     slot_fail_q;
  logic            [         PTR_W-1:0]                     mac_ptr_q;
  logic                                                     mac_rd_valid;
  logic                                                     mac_rd_take;
  logic            [    LINE_IDX_W-1:0]                     mac_rd_line;
  logic            [         LINES-1:0]                     mac_redo_q;
  logic                                                     mac_redo_any;
  logic            [    LINE_IDX_W-1:0]                     mac_redo_line;
  logic                                                     mac_ptr_skip;
  logic            [               1:0]                     ma_valid;
  logic            [               1:0][    LINE_IDX_W-1:0] ma_line;
  logic            [               1:0]                     ma_again;
  logic            [               1:0]                     ma_fail;
  logic            [               1:0][SME_MAC_SLOT_W-1:0] ma_slot;
  logic            [               1:0]                     ma_wr;

  // Data line fetches
  logic            [         PTR_W-1:0]                     rd_ptr_q;
  logic            [         LINES-1:0]                     arrived_q;
  logic            [         LINES-1:0]                     poison_q;
  logic            [         LINES-1:0]                     rderr_q;
  logic                                                     rd_need;
  logic            [    LINE_IDX_W-1:0]                     r_line;
  sme_data_t                                                old_rd_data;
  logic                                                     old_rd_en;
  logic            [    LINE_IDX_W-1:0]                     old_rd_addr;

  // Line info, one line ahead of the AES grants
  logic            [         PTR_W-1:0]                     seq_ptr_q;
  logic                                                     seq_ready;
  logic                                                     seq_load;
  logic                                                     info_valid_q;
  logic            [    LINE_IDX_W-1:0]                     info_line_q;
  sme_line_kind_e                                           info_kind_q;
  sme_keyid_t                                               info_key_q;
  sme_keyid_t                                               info_slot_key_q;
  logic            [     SME_TAG_W-1:0]                     info_tag_q;
  logic            [      SME_IV_W-1:0]                     info_iv_old_q;
  logic            [      SME_IV_W-1:0]                     info_iv_new;
  sme_grant_e                                               grant_q;
  logic                                                     grant_go;
  logic                                                     grant_last;
  sme_line_kind_e                                           seq_kind;
  logic            [  SME_MAX_KEYS-1:0]                     key_gcm;
  sme_keyid_t                                               seq_slot_key;
  logic            [       INDEX_W-1:0]                     index_mask;
  logic            [       INDEX_W-1:0]                     seq_index;

  // Ring of lines between the AES grants and the writes
  logic            [    LINE_IDX_W-1:0]                     ring_line       [ RING];
  sme_line_kind_e                                           ring_kind       [ RING];
  sme_keyid_t                                               ring_key        [ RING];
  sme_keyid_t                                               ring_slot_key   [ RING];
  logic            [     SME_TAG_W-1:0]                     ring_tag        [ RING];
  logic            [     SME_TAG_W-1:0]                     ring_mask_old   [ RING];
  logic            [     SME_TAG_W-1:0]                     ring_mask_new   [ RING];
  sme_data_t                                                ring_pads       [ RING];
  sme_data_t                                                ring_cipher     [ RING];
  logic            [     SME_TAG_W-1:0]                     ring_tag_new    [ RING];
  logic            [          RING-1:0]                     ring_match;
  logic            [          RING-1:0]                     ring_built;
  logic            [          RING-1:0]                     ring_hashed;
  logic            [        RING_W-1:0]                     alloc_ptr_q;
  logic            [        RING_W-1:0]                     line_slot_q;
  logic            [        RING_W-1:0]                     grant_slot;
  logic            [        RING_W-1:0]                     hash_ptr_q;
  logic            [        RING_W-1:0]                     write_ptr_q;
  logic            [         OCC_W-1:0]                     occupancy_q;
  logic                                                     hash_step_q;
  logic                                                     old_pending_q;
  logic            [        RING_W-1:0]                     old_slot_q;
  logic            [        RING_W-1:0]                     rsp_slot;
  sme_grant_e                                               rsp_grant;

  // Writes of a line: data, MAC slot and log entry
  logic                                                     wr_valid;
  logic                                                     wr_ok;
  sme_keyid_t                                               wr_key;
  sme_keyid_t                                               written_key_q   [LINES];
  logic                                                     wr_log;
  sme_log_class_e                                           wr_log_class;
  logic                                                     wr_dram_done_q;
  logic                                                     wr_mac_done_q;
  logic                                                     wr_mac_sent_q;
  logic                                                     wr_mac_taken;
  logic                                                     wr_mac_back;
  logic                                                     wr_log_done_q;
  logic                                                     wr_dram_now;
  logic                                                     wr_mac_now;
  logic                                                     wr_log_now;
  logic                                                     wr_finish;
  logic            [       COUNT_W-1:0]                     outstanding_q;
  logic            [         LINES-1:0]                     wrerr_q;
  logic            [         PTR_W-1:0]                     wrerr_ptr_q;

  logic                                                     page_quiet;
  logic                                                     lines_done;
  logic                                                     ring_empty;

  assign active = (state != PAGE_IDLE);
  assign drain_valid = (state == PAGE_SETTLE) || (state == PAGE_DRAIN);
  assign page_quiet = (state == PAGE_DRAIN) && quiet;
  assign ring_empty = (occupancy_q == '0);
  assign lines_done = (seq_ptr_q == PTR_W'(LINES)) && !info_valid_q;

  function automatic sme_line_t line_of(logic [PAGE_W-1:0] page, logic [LINE_IDX_W-1:0] line);
    return {page, line};
  endfunction

  // Page sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= PAGE_IDLE;
      page_q      <= '0;
      ovf_line_q  <= '0;
      ovf_keyid_q <= '0;
      settle_q    <= '0;
      wrerr_ptr_q <= '0;
    end else begin
      unique case (state)
        PAGE_IDLE: begin
          if (start) begin
            page_q      <= start_page;
            ovf_line_q  <= start_line;
            ovf_keyid_q <= start_keyid;
            settle_q    <= '0;
            state       <= PAGE_SETTLE;
          end
        end

        // The tracker's hold and its answer are each a clock behind the queue
        PAGE_SETTLE: begin
          settle_q <= settle_q + 1'b1;
          if (settle_q == 2'(SETTLE)) begin
            state <= PAGE_DRAIN;
          end
        end

        PAGE_DRAIN: begin
          if (page_quiet) begin
            state <= PAGE_CTR_REQ;
          end
        end

        PAGE_CTR_REQ: begin
          if (meta.ctr_req_ready) begin
            state <= PAGE_LINES;
          end
        end

        PAGE_LINES: begin
          if (lines_done && ring_empty && (mac_ptr_q == PTR_W'(LINES)) && !mac_redo_any) begin
            state <= PAGE_ROLL_REQ;
          end
        end

        PAGE_ROLL_REQ: begin
          if (meta.ctr_req_ready) begin
            state <= PAGE_ROLL_WAIT;
          end
        end

        PAGE_ROLL_WAIT: begin
          if (roll_rsp) begin
            state <= ctr_any_again ? PAGE_ROLL_REQ : PAGE_FLUSH;
          end
        end

        PAGE_FLUSH: begin
          if (outstanding_q == '0) begin
            wrerr_ptr_q <= '0;
            state       <= (wrerr_q != '0) ? PAGE_WRERR : PAGE_DONE;
          end
        end

        // Write errors, one log entry per failed line
        PAGE_WRERR: begin
          if (!wrerr_q[wrerr_ptr_q[LINE_IDX_W-1:0]] || log_ready) begin
            wrerr_ptr_q <= wrerr_ptr_q + 1'b1;
            if (wrerr_ptr_q == PTR_W'(LINES - 1)) begin
              state <= PAGE_DONE;
            end
          end
        end

        PAGE_DONE: begin
          state <= PAGE_IDLE;
        end

        default: state <= PAGE_IDLE;
      endcase
    end
  end

  assign done = (state == PAGE_DONE);

  // Counter line read, then the roll. Entry 0 is the read and entry 1 the roll. A read
  // handed back goes again while the lines wait for it.
  assign meta.ctr_req_valid = (state == PAGE_CTR_REQ) || (state == PAGE_ROLL_REQ) ||
      ((state == PAGE_LINES) && ctr_redo_q);
  assign meta.ctr_req_inc = (state == PAGE_ROLL_REQ);
  assign meta.ctr_req_roll = (state == PAGE_ROLL_REQ);
  assign meta.ctr_req_line = line_of(page_q, ovf_line_q);
  assign meta.ctr_req_keyid = ovf_keyid_q;
  assign meta.ctr_req_entry = META_ENTRY_W'(state == PAGE_ROLL_REQ);

  // The page has one counter request out, so at most one channel answers it
  assign ctr_any_valid = meta.ctr_rsp_valid || meta.ctr_ans_valid;
  assign ctr_any_roll = meta.ctr_ans_valid ? meta.ctr_ans_entry[0] : meta.ctr_rsp_entry[0];
  assign ctr_any_again = meta.ctr_ans_valid ? meta.ctr_ans_again : meta.ctr_rsp_again;
  assign ctr_any_fail = meta.ctr_ans_valid ? meta.ctr_ans_fail : meta.ctr_rsp_fail;
  assign ctr_any_line = meta.ctr_ans_valid ? meta.ctr_ans_line : meta.ctr_rsp_line;
  assign ctr_read_rsp = ctr_any_valid && !ctr_any_roll && !ctr_any_again;
  assign ctr_read_back = ctr_any_valid && !ctr_any_roll && ctr_any_again;
  assign roll_rsp = ctr_any_valid && ctr_any_roll;

  // The whole line carries what the page needs, and the pinned line never overflows
  /* verilator lint_off UNUSEDSIGNAL */
  logic ctr_rsp_unused;
  assign ctr_rsp_unused = ^{
    meta.ctr_rsp_entry,
    meta.ctr_rsp_major,
    meta.ctr_rsp_minor,
    meta.ctr_rsp_overflow,
    meta.ctr_ans_entry,
    meta.ctr_ans_major,
    meta.ctr_ans_minor,
    meta.ctr_ans_overflow
  };
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_redo_q <= 1'b0;
    end else if (start) begin
      ctr_redo_q <= 1'b0;
    end else if (ctr_read_back) begin
      ctr_redo_q <= 1'b1;
    end else if ((state == PAGE_LINES) && meta.ctr_req_ready) begin
      ctr_redo_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctr_known_q <= 1'b0;
      ctr_fail_q  <= 1'b0;
    end else if (start) begin
      ctr_known_q <= 1'b0;
      ctr_fail_q  <= 1'b0;
    end else if (ctr_read_rsp) begin
      ctr_known_q <= 1'b1;
      ctr_fail_q  <= ctr_any_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (ctr_read_rsp) begin
      for (int unsigned i = 0; i < LINES; i++) begin
        minor_q[i] <= ctr_any_line[SME_CTR_MINOR_LSB+SME_MINOR_W*i+:SME_MINOR_W];
      end
    end
  end

  // The new major is formed in halves over two clocks, so it is right two clocks after the
  // answer, which is the earliest a line's first grant can go out
  sme_inc_split #(
      .WIDTH(SME_MAJOR_W)
  ) u_major (
      .clk       (clk),
      .load      (ctr_read_rsp),
      .in_value  (ctr_any_line[SME_CTR_MAJOR_LSB+:SME_MAJOR_W]),
      .value     (major_q),
      .value_next(major_new_q)
  );

  // MAC answers from both channels. The head line's slot write is the only write out,
  // and every read of that line has been answered before it, so the entry tells the two
  // apart.
  assign ma_valid = {meta.mac_ans_valid, meta.mac_rsp_valid};
  assign ma_line  = {meta.mac_ans_entry[LINE_IDX_W-1:0], meta.mac_rsp_entry[LINE_IDX_W-1:0]};
  assign ma_again = {meta.mac_ans_again, meta.mac_rsp_again};
  assign ma_fail  = {meta.mac_ans_fail, meta.mac_rsp_fail};
  assign ma_slot  = {meta.mac_ans_slot, meta.mac_rsp_slot};

  for (genvar k = 0; k < 2; k++) begin : g_mac_wr
    assign ma_wr[k] = wr_mac_sent_q && (ma_line[k] == ring_line[write_ptr_q]);
  end

  // MAC slot reads of every line but the overflowing one, behind the slot writes. Reads
  // handed back go first, lowest line first.
  always_comb begin
    mac_redo_line = '0;
    for (int i = LINES - 1; i >= 0; i--) begin
      if (mac_redo_q[i]) mac_redo_line = LINE_IDX_W'(i);
    end
  end

  assign mac_redo_any = (mac_redo_q != '0);
  assign mac_ptr_skip = (mac_ptr_q[LINE_IDX_W-1:0] == ovf_line_q);
  assign mac_rd_valid = (state == PAGE_LINES) &&
      (mac_redo_any || ((mac_ptr_q != PTR_W'(LINES)) && !mac_ptr_skip));
  assign mac_rd_line = mac_redo_any ? mac_redo_line : mac_ptr_q[LINE_IDX_W-1:0];
  assign mac_rd_take = mac_rd_valid && !wr_mac_now && meta.mac_req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mac_ptr_q    <= '0;
      mac_redo_q   <= '0;
      slot_valid_q <= '0;
      slot_fail_q  <= '0;
    end else if (start) begin
      mac_ptr_q    <= '0;
      mac_redo_q   <= '0;
      slot_valid_q <= '0;
      slot_fail_q  <= '0;
    end else begin
      if ((state == PAGE_LINES) && (mac_ptr_q != PTR_W'(LINES)) && !mac_redo_any &&
          (mac_ptr_skip || mac_rd_take)) begin
        mac_ptr_q <= mac_ptr_q + 1'b1;
      end
      if (mac_rd_take && mac_redo_any) begin
        mac_redo_q[mac_redo_line] <= 1'b0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (ma_valid[k] && !ma_wr[k]) begin
          if (ma_again[k]) begin
            mac_redo_q[ma_line[k]] <= 1'b1;
          end else begin
            slot_valid_q[ma_line[k]] <= 1'b1;
            slot_fail_q[ma_line[k]]  <= ma_fail[k];
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned k = 0; k < 2; k++) begin
      if (ma_valid[k] && !ma_wr[k] && !ma_again[k]) begin
        slot_q[ma_line[k]] <= ma_slot[k];
      end
    end
  end

  // MAC port: the slot write of the head line first
  assign meta.mac_req_valid = wr_mac_now || mac_rd_valid;
  assign meta.mac_req_write = wr_mac_now;
  assign meta.mac_req_line = line_of(page_q, wr_mac_now ? ring_line[write_ptr_q] : mac_rd_line);
  assign meta.mac_req_tag = wr_ok ? ring_tag_new[write_ptr_q] : '0;
  assign meta.mac_req_keyid = wr_key;
  assign meta.mac_req_entry = META_ENTRY_W'(wr_mac_now ? ring_line[write_ptr_q] : mac_rd_line);

  // Fetch every line that has been written since the build. The line that overflowed
  // is not read, because its new content comes from its write.
  assign rd_need = (state == PAGE_LINES) && ctr_known_q && (rd_ptr_q != PTR_W'(LINES)) &&
      (rd_ptr_q[LINE_IDX_W-1:0] != ovf_line_q) && !ctr_fail_q &&
      !((major_q == '0) && (minor_q[rd_ptr_q[LINE_IDX_W-1:0]] == '0));

  assign dram.ar_valid = rd_need;
  assign dram.ar_idx = {1'b1, rd_ptr_q[LINE_IDX_W-1:0]};
  assign dram.ar_line = line_of(page_q, rd_ptr_q[LINE_IDX_W-1:0]);
  assign r_line = dram.r_idx[LINE_IDX_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_ptr_q  <= '0;
      arrived_q <= '0;
      poison_q  <= '0;
      rderr_q   <= '0;
    end else if (start) begin
      rd_ptr_q  <= '0;
      arrived_q <= '0;
      poison_q  <= '0;
      rderr_q   <= '0;
    end else begin
      if ((state == PAGE_LINES) && ctr_known_q && (rd_ptr_q != PTR_W'(LINES)) &&
          (!rd_need || dram.ar_ready)) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (dram.r_valid) begin
        arrived_q[r_line] <= 1'b1;
        poison_q[r_line]  <= dram.r_poison;
        rderr_q[r_line]   <= (dram.r_resp != SME_RESP_OKAY);
      end
    end
  end

  // Old ciphertext of every fetched line
  sme_ram_1r1w #(
      .DEPTH(LINES),
      .WIDTH(SME_DATA_W)
  ) u_old_cipher (
      .clk    (clk),
      .wr_en  (dram.r_valid),
      .wr_addr(r_line),
      .wr_data(dram.r_data),
      .rd_en  (old_rd_en),
      .rd_addr(old_rd_addr),
      .rd_data(old_rd_data)
  );

  // Line info. The region base is aligned to its size, so the line index is the low bits
  // of the line number.
  always_comb begin
    index_mask = '0;
    for (int unsigned b = 0; b < INDEX_W; b++) begin
      index_mask[b] = (b < INDEX_LOW_W + 32'(prot_size_sel));
    end
  end

  // Key IDs in GCM mode, none above NUM_KEYS
  for (genvar key = 0; key < SME_MAX_KEYS; key++) begin : g_key_gcm
    if (key < NUM_KEYS) begin : g_key
      assign key_gcm[key] = (mode[key] == SME_MODE_GCM);
    end else begin : g_none
      assign key_gcm[key] = 1'b0;
    end
  end

  assign seq_index = INDEX_W'(line_of(page_q, seq_ptr_q[LINE_IDX_W-1:0])) & index_mask;
  assign seq_slot_key = slot_q[seq_ptr_q[LINE_IDX_W-1:0]][SME_MAC_KEYID_LSB+:SME_KEYID_W];

  always_comb begin
    logic [LINE_IDX_W-1:0] line;
    line = seq_ptr_q[LINE_IDX_W-1:0];
    if (ctr_fail_q) begin
      seq_kind = LINE_BAD_TAG;
    end else if ((major_q == '0) && (minor_q[line] == '0)) begin
      seq_kind = LINE_FRESH;
    end else if (slot_fail_q[line]) begin
      seq_kind = LINE_NO_SLOT;
    end else if (!key_gcm[seq_slot_key]) begin
      seq_kind = LINE_BAD_KEY;
    end else if (poison_q[line]) begin
      seq_kind = LINE_POISON;
    end else if (rderr_q[line]) begin
      seq_kind = LINE_RDERR;
    end else if (slot_q[line][SME_MAC_RSVD_BIT]) begin
      seq_kind = LINE_BAD_TAG;
    end else begin
      seq_kind = LINE_REENC;
    end
  end

  // A line is ready once its slot and, if it was written, its old ciphertext are here
  assign seq_ready = (state == PAGE_LINES) && ctr_known_q && (seq_ptr_q != PTR_W'(LINES)) &&
      slot_valid_q[seq_ptr_q[LINE_IDX_W-1:0]] &&
      (arrived_q[seq_ptr_q[LINE_IDX_W-1:0]] || ctr_fail_q ||
       ((major_q == '0) && (minor_q[seq_ptr_q[LINE_IDX_W-1:0]] == '0)));
  assign seq_load = seq_ready && (!info_valid_q || (grant_go && grant_last));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_ptr_q    <= '0;
      info_valid_q <= 1'b0;
      grant_q      <= GRANT_MASK;
    end else if (start) begin
      seq_ptr_q    <= '0;
      info_valid_q <= 1'b0;
      grant_q      <= GRANT_MASK;
    end else begin
      if ((state == PAGE_LINES) && (seq_ptr_q != PTR_W'(LINES)) &&
          (seq_ptr_q[LINE_IDX_W-1:0] == ovf_line_q)) begin
        seq_ptr_q <= seq_ptr_q + 1'b1;
      end else if (seq_load) begin
        seq_ptr_q <= seq_ptr_q + 1'b1;
      end
      if (seq_load && (seq_ptr_q[LINE_IDX_W-1:0] != ovf_line_q)) begin
        info_valid_q <= 1'b1;
      end else if (grant_go && grant_last) begin
        info_valid_q <= 1'b0;
      end
      if (grant_go) begin
        grant_q <= grant_last ? GRANT_MASK : sme_grant_e'(grant_q + 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (seq_load) begin
      info_line_q     <= seq_ptr_q[LINE_IDX_W-1:0];
      info_kind_q     <= seq_kind;
      info_key_q      <= (seq_kind == LINE_REENC) ? seq_slot_key : ovf_keyid_q;
      info_slot_key_q <= seq_slot_key;
      info_tag_q      <= slot_q[seq_ptr_q[LINE_IDX_W-1:0]][SME_TAG_W-1:0];
      info_iv_old_q   <= {seq_index, major_q, minor_q[seq_ptr_q[LINE_IDX_W-1:0]], 4'b0000};
    end
  end

  assign info_iv_new = {info_iv_old_q[SME_IV_W-1-:INDEX_W], major_new_q, SME_MINOR_W'(0), 4'b0000};

  // AES grants, only with a ring slot for the line's results
  assign grant_last = (grant_q == GRANT_NEW);
  assign aes.req_valid = info_valid_q && ((grant_q != GRANT_MASK) || (occupancy_q != OCC_W'(RING)));
  assign aes.req_keyid = info_key_q;
  assign aes.req_internal = 1'b0;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign grant_slot = (grant_q == GRANT_MASK) ? alloc_ptr_q : line_slot_q;
  assign aes.req_tag = {1'b1, (AES_TAG_W - 1)'({grant_q, grant_slot})};
  assign grant_go = aes.req_valid && aes.req_ready;

  always_comb begin
    aes.req_data = '0;
    unique case (grant_q)
      GRANT_MASK: begin
        aes.req_data[0+:SME_BLOCK_W] = sme_ctr_block(info_iv_old_q, 32'd1);
        aes.req_data[SME_BLOCK_W+:SME_BLOCK_W] = sme_ctr_block(info_iv_new, 32'd1);
      end
      GRANT_OLD: begin
        for (int unsigned k = 0; k < SME_LINE_BLOCKS; k++) begin
          aes.req_data[k*SME_BLOCK_W+:SME_BLOCK_W] = sme_ctr_block(info_iv_old_q, 32'(k + 2));
        end
      end
      default: begin
        for (int unsigned k = 0; k < SME_LINE_BLOCKS; k++) begin
          aes.req_data[k*SME_BLOCK_W+:SME_BLOCK_W] = sme_ctr_block(info_iv_new, 32'(k + 2));
        end
      end
    endcase
  end

  // Ring slots are taken at the mask grant
  always_ff @(posedge clk) begin
    if (grant_go && (grant_q == GRANT_MASK)) begin
      line_slot_q                <= alloc_ptr_q;
      ring_line[alloc_ptr_q]     <= info_line_q;
      ring_kind[alloc_ptr_q]     <= info_kind_q;
      ring_key[alloc_ptr_q]      <= info_key_q;
      ring_slot_key[alloc_ptr_q] <= info_slot_key_q;
      ring_tag[alloc_ptr_q]      <= info_tag_q;
    end
  end

  // AES results. The old pads of a fresh line are dropped, so that its new ciphertext is
  // the new pads alone, the encryption of zeros.
  assign rsp_slot  = aes.rsp_tag[RING_W-1:0];
  assign rsp_grant = sme_grant_e'(aes.rsp_tag[RING_W+:2]);

  always_ff @(posedge clk) begin
    if (aes.rsp_valid) begin
      unique case (rsp_grant)
        GRANT_MASK: begin
          ring_mask_old[rsp_slot] <= aes.rsp_data[0+:SME_TAG_W];
          ring_mask_new[rsp_slot] <= aes.rsp_data[SME_BLOCK_W+:SME_TAG_W];
        end
        GRANT_OLD: begin
          ring_pads[rsp_slot] <= (ring_kind[rsp_slot] == LINE_FRESH) ? '0 : aes.rsp_data;
        end
        default: begin
          ring_pads[rsp_slot] <= ring_pads[rsp_slot] ^ aes.rsp_data;
        end
      endcase
    end
    if (old_pending_q) begin
      ring_cipher[old_slot_q] <= (ring_kind[old_slot_q] == LINE_REENC) ? old_rd_data : '0;
    end
  end

  // The old ciphertext is read as the new pads arrive
  assign old_rd_en   = aes.rsp_valid && (rsp_grant == GRANT_NEW);
  assign old_rd_addr = ring_line[rsp_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_pending_q <= 1'b0;
    end else begin
      old_pending_q <= old_rd_en;
    end
  end

  always_ff @(posedge clk) begin
    if (old_rd_en) begin
      old_slot_q <= rsp_slot;
    end
  end

  // GHASH: check of the old ciphertext, then the tag of the new one
  assign ghash.req_valid = ring_built[hash_ptr_q] && !ring_hashed[hash_ptr_q];
  assign ghash.req_meta = 1'b0;
  assign ghash.req_keyid = ring_key[hash_ptr_q];
  assign ghash.req_internal = 1'b0;
  assign ghash.req_line = line_of(page_q, ring_line[hash_ptr_q]);
  assign ghash.req_data = hash_step_q ? (ring_cipher[hash_ptr_q] ^ ring_pads[hash_ptr_q]) :
      ring_cipher[hash_ptr_q];
  assign ghash.req_mask = hash_step_q ? ring_mask_new[hash_ptr_q] : ring_mask_old[hash_ptr_q];
  assign ghash.req_expect = ring_tag[hash_ptr_q];
  assign ghash.req_entry = {1'b1, (GH_ENTRY_W - 1)'({hash_step_q, hash_ptr_q})};

  // Writes of the head line
  assign wr_valid = ring_hashed[write_ptr_q] && (occupancy_q != '0);

  // A fresh line belongs to the overflowing write's key ID. A line whose slot was lost
  // to a failed MAC fill has no key ID left to keep.
  assign wr_key = (ring_kind[write_ptr_q] == LINE_FRESH) ? ovf_keyid_q :
      (ring_kind[write_ptr_q] == LINE_NO_SLOT) ? '0 : ring_slot_key[write_ptr_q];
  assign wr_ok = (ring_kind[write_ptr_q] == LINE_FRESH) ||
      ((ring_kind[write_ptr_q] == LINE_REENC) && ring_match[write_ptr_q]);

  always_comb begin
    wr_log = 1'b1;
    unique case (ring_kind[write_ptr_q])
      LINE_REENC: begin
        wr_log       = !ring_match[write_ptr_q];
        wr_log_class = SME_LOG_REKEY_TAG;
      end
      LINE_BAD_TAG: wr_log_class = SME_LOG_REKEY_TAG;
      LINE_BAD_KEY: wr_log_class = SME_LOG_REKEY_KEY;
      LINE_POISON:  wr_log_class = SME_LOG_DATA_POISON;
      LINE_RDERR:   wr_log_class = SME_LOG_DRAM_RDERR;
      default: begin
        wr_log       = 1'b0;
        wr_log_class = SME_LOG_NONE;
      end
    endcase
  end

  assign wr_dram_now = wr_valid && !wr_dram_done_q;
  assign wr_mac_now = wr_valid && !wr_mac_done_q && !wr_mac_sent_q;

  // The slot write is taken at the handshake, or at its answer when the cache answers
  // writes. One handed back is sent again.
  assign wr_mac_back = ma_valid[0] && ma_wr[0] && ma_again[0] ||
      ma_valid[1] && ma_wr[1] && ma_again[1];
  if (MAC_WRITE_ACK) begin : g_take_answer
    assign wr_mac_taken = ma_valid[0] && ma_wr[0] && !ma_again[0] ||
        ma_valid[1] && ma_wr[1] && !ma_again[1];
  end else begin : g_take_ready
    assign wr_mac_taken = wr_mac_now && meta.mac_req_ready;
  end
  assign wr_log_now = wr_valid && wr_log && !wr_log_done_q && (state == PAGE_LINES);
  assign wr_finish = wr_valid && (wr_dram_done_q || dram.w_ready) &&
      (wr_mac_done_q || wr_mac_taken) && (!wr_log || wr_log_done_q || log_ready);

  assign dram.w_valid = wr_dram_now;
  assign dram.w_idx = {1'b1, ring_line[write_ptr_q]};
  assign dram.w_line = line_of(page_q, ring_line[write_ptr_q]);
  assign dram.w_data = wr_ok ? (ring_cipher[write_ptr_q] ^ ring_pads[write_ptr_q]) : '0;
  assign dram.w_strb = '1;
  assign dram.w_poison = 1'b0;

  // One log port for failed lines and, at the end, write errors
  assign log_valid = wr_log_now || ((state == PAGE_WRERR) && wrerr_q[wrerr_ptr_q[LINE_IDX_W-1:0]]);
  assign log_class = wr_log_now ? wr_log_class : SME_LOG_DRAM_WRERR;
  assign log_line = line_of(
      page_q, wr_log_now ? ring_line[write_ptr_q] : wrerr_ptr_q[LINE_IDX_W-1:0]
  );
  assign log_keyid = wr_log_now ? ring_slot_key[write_ptr_q] :
      written_key_q[wrerr_ptr_q[LINE_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (wr_finish) begin
      written_key_q[ring_line[write_ptr_q]] <= wr_key;
    end
  end

  // Ring pointers and flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      alloc_ptr_q    <= '0;
      hash_ptr_q     <= '0;
      write_ptr_q    <= '0;
      occupancy_q    <= '0;
      hash_step_q    <= 1'b0;
      ring_built     <= '0;
      ring_hashed    <= '0;
      ring_match     <= '0;
      wr_dram_done_q <= 1'b0;
      wr_mac_done_q  <= 1'b0;
      wr_mac_sent_q  <= 1'b0;
      wr_log_done_q  <= 1'b0;
    end else begin
      if (grant_go && (grant_q == GRANT_MASK)) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      occupancy_q <= occupancy_q + OCC_W'(grant_go && (grant_q == GRANT_MASK)) - OCC_W'(wr_finish);

      if (old_pending_q) begin
        ring_built[old_slot_q] <= 1'b1;
      end

      if (ghash.req_valid && ghash.req_ready) begin
        hash_step_q <= !hash_step_q;
        if (hash_step_q) begin
          hash_ptr_q <= hash_ptr_q + 1'b1;
        end
      end
      if (ghash.rsp_valid) begin
        if (ghash.rsp_entry[RING_W]) begin
          ring_hashed[ghash.rsp_entry[RING_W-1:0]] <= 1'b1;
        end else begin
          ring_match[ghash.rsp_entry[RING_W-1:0]] <= ghash.rsp_match;
        end
      end

      if (wr_finish) begin
        wr_dram_done_q <= 1'b0;
        wr_mac_done_q <= 1'b0;
        wr_mac_sent_q <= 1'b0;
        wr_log_done_q <= 1'b0;
        ring_built[write_ptr_q] <= 1'b0;
        ring_hashed[write_ptr_q] <= 1'b0;
        write_ptr_q <= write_ptr_q + 1'b1;
      end else begin
        if (dram.w_valid && dram.w_ready) begin
          wr_dram_done_q <= 1'b1;
        end
        if (wr_mac_now && meta.mac_req_ready) begin
          wr_mac_sent_q <= 1'b1;
        end
        if (wr_mac_taken) begin
          wr_mac_done_q <= 1'b1;
          wr_mac_sent_q <= 1'b0;
        end
        if (wr_mac_back) begin
          wr_mac_sent_q <= 1'b0;
        end
        if (wr_log_now && log_ready) begin
          wr_log_done_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ghash.rsp_valid && ghash.rsp_entry[RING_W]) begin
      ring_tag_new[ghash.rsp_entry[RING_W-1:0]] <= ghash.rsp_tag;
    end
  end

  // DRAM B of every line write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      wrerr_q       <= '0;
    end else begin
      outstanding_q <= outstanding_q + COUNT_W'(dram.w_valid && dram.w_ready) -
          COUNT_W'(dram.b_valid);
      if (start) begin
        wrerr_q <= '0;
      end else if (dram.b_valid && (dram.b_resp != SME_RESP_OKAY)) begin
        wrerr_q[dram.b_idx[LINE_IDX_W-1:0]] <= 1'b1;
      end
    end
  end

endmodule
