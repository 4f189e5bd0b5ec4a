// Rekey unit: page re-encryption on minor overflow and the region build. Overflowing
// pages wait in a short queue and are re-encrypted one at a time by sme_rekey_page. A build
// first holds the metadata cache's invalidation request until the cache has drained and
// dropped everything, hashes the all-zero AAD once, and streams the whole tree through the
// AES data group four J0 blocks at a time into the line writer.
module sme_rekey
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned NUM_KEYS = 128,
    // The cache answers MAC writes, and a write counts as taken at its answer
    parameter bit MAC_WRITE_ACK = 1'b0
) (
    input logic clk,
    input logic rst_n,

    sme_cfg_if.dst      cfg,
    sme_build_if.rekey  build,
    sme_inval_if.rekey  inval,
    sme_keyctl_if.rekey keyctl,
    sme_rekey_if.rekey  trk,
    sme_meta_if.trk     meta,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_dram_if.client  dram,

    // Log entries of the metadata side pass through, and ours go between them
    sme_log_if.dst log_in,
    sme_log_if.src log,

    // Counter line of a released page
    output logic      unpin_valid,
    output sme_line_t unpin_line,

    // Pulse: a page's re-encryption has finished
    output logic page_done
);

  // Line counts, as log2 of lines
  localparam int unsigned PAGE_LOG2 = SME_PAGE_LINES_LOG2 + SME_LINE_SIZE_LOG2;
  localparam int unsigned PAGES_LOG2_MIN = SME_REGION_LOG2_MIN - PAGE_LOG2;
  localparam int unsigned MAC_LINES_LOG2_MIN = SME_REGION_LOG2_MIN - 3 - SME_LINE_SIZE_LOG2;
  localparam int unsigned ARITY_LOG2 = $clog2(SME_TREE_ARITY);
  localparam int unsigned TOP_LOG2 = $clog2(SME_TOP_VERSIONS);
  localparam int unsigned META_SHIFT = SME_REGION_LOG2_MIN - 2 - SME_LINE_SIZE_LOG2;
  localparam int unsigned GROUP_LOG2 = $clog2(SME_LINE_BLOCKS);
  // Lines of a 16 GiB build fit with room to spare
  localparam int unsigned COUNT_W = 23;
  localparam int unsigned GROUP_COUNT_W = COUNT_W - GROUP_LOG2;
  localparam int unsigned J0_COUNTER = 1;
  localparam int unsigned PAGES = trk.PAGES;
  localparam int unsigned PAGE_W = trk.PAGE_W;
  localparam int unsigned QPTR_W = $clog2(PAGES);
  localparam int unsigned QCNT_W = $clog2(PAGES + 1);

  typedef enum logic [2:0] {
    REKEY_IDLE,
    REKEY_INVAL,
    REKEY_HASH_REQ,
    REKEY_HASH_WAIT,
    REKEY_LINES,
    REKEY_DRAIN
  } sme_rekey_state_e;

  // Counter lines and every node level, in groups of four, as shifts of the size field. Each
  // level has an eighth of the lines of the one below, down to at most 64 nodes, so the
  // smallest level has 16 lines and every count is a whole number of groups.
  function automatic logic [GROUP_COUNT_W-1:0] tree_groups(logic [2:0] size_sel);
    int unsigned level_log2;
    logic [GROUP_COUNT_W-1:0] groups;
    level_log2 = PAGES_LOG2_MIN + int'(size_sel);
    groups = GROUP_COUNT_W'(1) << (level_log2 - GROUP_LOG2);
    for (int unsigned level = 1; level <= SME_TREE_LEVELS_MAX; level++) begin
      if (level_log2 > TOP_LOG2) begin
        level_log2 = level_log2 - ARITY_LOG2;
        groups = groups + (GROUP_COUNT_W'(1) << (level_log2 - GROUP_LOG2));
      end
    end
    return groups;
  endfunction

  // J0 of a metadata line under version 0, in bus byte order
  function automatic sme_block_t meta_j0(sme_line_t line);
    logic       [SME_BLOCK_W-1:0] value;
    sme_block_t                   bus;
    value = {line, SME_VERSION_W'(0), 6'd0, 32'(J0_COUNTER)};
    for (int unsigned k = 0; k < SME_BLOCK_W / 8; k++) begin
      bus[8*k+:8] = value[SME_BLOCK_W-8-8*k+:8];
    end
    return bus;
  endfunction

  sme_rekey_state_e                           state;
  sme_line_t                                  next_line;
  logic             [      GROUP_COUNT_W-1:0] groups_left;
  logic             [          SME_TAG_W-1:0] hash_tag;
  logic                                       done_q;
  logic                                       failed_q;

  // Build start, held while a page is re-encrypted
  logic                                       build_pending;
  logic                                       build_go;
  logic                                       build_idle;

  // Page queue
  logic             [              PAGES-1:0] queue_valid;
  logic             [             PAGE_W-1:0] queue_page    [PAGES];
  logic             [SME_PAGE_LINES_LOG2-1:0] queue_line    [PAGES];
  sme_keyid_t                                 queue_keyid   [PAGES];
  sme_trk_idx_t                               queue_entry   [PAGES];
  logic             [             QPTR_W-1:0] queue_head;
  logic             [             QPTR_W-1:0] queue_tail;
  logic             [             QCNT_W-1:0] queue_count;
  logic                                       queue_match;
  logic                                       queue_push;
  logic                                       page_start;
  logic                                       page_active;
  logic                                       page_finish;
  sme_geom_t                                  geom;

  // Page engine and build on the shared ports
  sme_aes_if #(.BLOCKS(SME_LINE_BLOCKS)) page_aes ();
  sme_ghash_if page_ghash ();
  sme_dram_if page_dram ();
  sme_dram_if build_dram ();
  logic                               page_log_valid;
  logic                               page_log_ready;
  sme_log_class_e                     page_log_class;
  sme_line_t                          page_log_line;
  sme_keyid_t                         page_log_keyid;
  logic                               build_aes_valid;
  logic                               build_ghash_valid;
  logic                               build_aes_rsp;
  logic                               build_ghash_rsp;

  // Line writer
  logic                               issue;
  logic                               room;
  logic                               writer_idle;
  logic                               write_error;
  logic           [GROUP_COUNT_W-1:0] total_groups;
  sme_line_t                          first_line;

  // Geometry of this build
  assign total_groups = tree_groups(cfg.cfg.prot_size_sel);
  assign first_line = {cfg.cfg.meta_base, META_SHIFT'(0)}
      | (SME_LINE_W'(1) << (MAC_LINES_LOG2_MIN + int'(cfg.cfg.prot_size_sel)));

  // Command sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= REKEY_IDLE;
      next_line   <= '0;
      groups_left <= '0;
      hash_tag    <= '0;
      done_q      <= 1'b0;
      failed_q    <= 1'b0;
    end else begin
      done_q <= 1'b0;

      unique case (state)
        REKEY_IDLE: begin
          if (build_go) begin
            next_line   <= first_line;
            groups_left <= total_groups;
            state       <= REKEY_INVAL;
          end
        end

        REKEY_INVAL: begin
          if (inval.done) begin
            state <= REKEY_HASH_REQ;
          end
        end

        REKEY_HASH_REQ: begin
          if (ghash.req_ready && !page_active) begin
            state <= REKEY_HASH_WAIT;
          end
        end

        REKEY_HASH_WAIT: begin
          if (build_ghash_rsp) begin
            hash_tag <= ghash.rsp_tag;
            state    <= REKEY_LINES;
          end
        end

        REKEY_LINES: begin
          if (issue) begin
            next_line   <= next_line + SME_LINE_W'(SME_LINE_BLOCKS);
            groups_left <= groups_left - 1'b1;
            if (groups_left == GROUP_COUNT_W'(1)) begin
              state <= REKEY_DRAIN;
            end
          end
        end

        REKEY_DRAIN: begin
          if (writer_idle) begin
            done_q   <= 1'b1;
            failed_q <= write_error;
            state    <= REKEY_IDLE;
          end
        end

        default: state <= REKEY_IDLE;
      endcase
    end
  end

  assign build.done = done_q;
  assign build.failed = failed_q;

  // Drain and drop the metadata cache
  assign inval.req = (state == REKEY_INVAL);

  assign build_idle = (state == REKEY_IDLE);

  // A build that arrives while a page is under way waits for it
  assign build_go = (build.start || build_pending) && !page_active && (queue_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      build_pending <= 1'b0;
    end else if (build_go) begin
      build_pending <= 1'b0;
    end else if (build.start) begin
      build_pending <= 1'b1;
    end
  end

  // Pages, in the order they overflowed. A second overflow on a queued page only waits.
  always_comb begin
    queue_match = 1'b0;
    for (int k = 0; k < PAGES; k++) begin
      if (queue_valid[k] && (queue_page[k] == trk.ovf_line[SME_LINE_W-1:SME_PAGE_LINES_LOG2])) begin
        queue_match = 1'b1;
      end
    end
  end

  assign trk.ovf_ready = queue_match || (queue_count != QCNT_W'(PAGES));
  assign queue_push = trk.ovf_valid && !queue_match && (queue_count != QCNT_W'(PAGES));

  // A page starts only when no key update is being applied, so that every line is
  // re-encrypted wholly under the old keys or wholly under the new ones
  assign page_start = !page_active && (queue_count != '0) && build_idle &&
      !build_pending && !build.start && !keyctl.hold_apply;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid <= '0;
      queue_head  <= '0;
      queue_tail  <= '0;
      queue_count <= '0;
    end else begin
      if (queue_push) begin
        queue_valid[queue_tail] <= 1'b1;
        queue_tail <= queue_tail + 1'b1;
      end
      if (page_finish) begin
        queue_valid[queue_head] <= 1'b0;
        queue_head <= queue_head + 1'b1;
      end
      queue_count <= queue_count + QCNT_W'(queue_push) - QCNT_W'(page_finish);
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      queue_page[queue_tail]  <= trk.ovf_line[SME_LINE_W-1:SME_PAGE_LINES_LOG2];
      queue_line[queue_tail]  <= trk.ovf_line[SME_PAGE_LINES_LOG2-1:0];
      queue_keyid[queue_tail] <= trk.ovf_keyid;
      queue_entry[queue_tail] <= trk.ovf_entry;
    end
  end

  for (genvar k = 0; k < PAGES; k++) begin : g_page
    assign trk.page_valid[k] = queue_valid[k];
    assign trk.page_num[k]   = queue_page[k];
  end

  assign trk.drain_page = queue_page[queue_head];
  assign trk.release_valid = page_finish;
  assign trk.release_entry = queue_entry[queue_head];
  assign page_done = page_finish;

  // The released page's counter line loses its pin
  always_ff @(posedge clk) begin
    geom <= sme_geom_of(cfg.cfg);
  end

  assign unpin_valid = page_finish;
  assign unpin_line = sme_chain_line(
      geom,
      SME_PAGE_W'(({queue_page[queue_head], SME_PAGE_LINES_LOG2'(0)} & geom.index_mask)
                        >> SME_PAGE_LINES_LOG2),
      0
  );

  sme_rekey_page #(
      .NUM_KEYS     (NUM_KEYS),
      .MAC_WRITE_ACK(MAC_WRITE_ACK)
  ) u_page (
      .clk          (clk),
      .rst_n        (rst_n),
      .prot_size_sel(cfg.cfg.prot_size_sel),
      .start        (page_start),
      .start_page   (queue_page[queue_head]),
      .start_line   (queue_line[queue_head]),
      .start_keyid  (queue_keyid[queue_head]),
      .active       (page_active),
      .done         (page_finish),
      .drain_valid  (trk.drain_valid),
      .quiet        (trk.quiet),
      .mode         (keyctl.mode),
      .log_valid    (page_log_valid),
      .log_ready    (page_log_ready),
      .log_class    (page_log_class),
      .log_line     (page_log_line),
      .log_keyid    (page_log_keyid),
      .meta         (meta),
      .aes          (page_aes),
      .ghash        (page_ghash),
      .dram         (page_dram)
  );

  // Log, the metadata side first
  assign page_log_ready = !log_in.valid;
  assign log.valid = log_in.valid || page_log_valid;
  assign log.log_class = log_in.valid ? log_in.log_class : page_log_class;
  assign log.line = log_in.valid ? log_in.line : page_log_line;
  assign log.keyid = log_in.valid ? log_in.keyid : page_log_keyid;

  // AES data group. Results carry the requester in the top bit of their tag.
  assign build_aes_valid = (state == REKEY_LINES) && room;
  assign aes.req_valid = page_active ? page_aes.req_valid : build_aes_valid;
  assign aes.req_keyid = page_active ? page_aes.req_keyid : '0;
  assign aes.req_internal = !page_active;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign aes.req_tag = page_active ? page_aes.req_tag : '0;
  assign page_aes.req_ready = page_active && aes.req_ready;
  assign page_aes.rsp_valid = aes.rsp_valid && aes.rsp_tag[aes.TAG_W-1];
  assign page_aes.rsp_data = aes.rsp_data;
  assign page_aes.rsp_tag = aes.rsp_tag;
  assign build_aes_rsp = aes.rsp_valid && !aes.rsp_tag[aes.TAG_W-1];

  always_comb begin
    if (page_active) begin
      aes.req_data = page_aes.req_data;
    end else begin
      for (int unsigned block = 0; block < SME_LINE_BLOCKS; block++) begin
        aes.req_data[block*SME_BLOCK_W+:SME_BLOCK_W] =
            meta_j0({next_line[SME_LINE_W-1:GROUP_LOG2], GROUP_LOG2'(block)});
      end
    end
  end

  assign issue = build_aes_valid && !page_active && aes.req_ready;

  // GHASH: the hash of the all-zero AAD under the internal key, or the page's lines
  assign build_ghash_valid = (state == REKEY_HASH_REQ) && !page_active;
  assign ghash.req_valid = page_active ? page_ghash.req_valid : build_ghash_valid;
  assign ghash.req_meta = page_active ? page_ghash.req_meta : 1'b1;
  assign ghash.req_keyid = page_active ? page_ghash.req_keyid : '0;
  assign ghash.req_internal = page_active ? page_ghash.req_internal : 1'b1;
  assign ghash.req_line = page_active ? page_ghash.req_line : '0;
  assign ghash.req_data = page_active ? page_ghash.req_data : '0;
  assign ghash.req_mask = page_active ? page_ghash.req_mask : '0;
  assign ghash.req_expect = page_active ? page_ghash.req_expect : '0;
  assign ghash.req_entry = page_active ? page_ghash.req_entry : '0;
  assign page_ghash.req_ready = page_active && ghash.req_ready;
  assign page_ghash.rsp_valid = ghash.rsp_valid && ghash.rsp_entry[ghash.ENTRY_W-1];
  assign page_ghash.rsp_entry = ghash.rsp_entry;
  assign page_ghash.rsp_tag = ghash.rsp_tag;
  assign page_ghash.rsp_match = ghash.rsp_match;
  assign build_ghash_rsp = ghash.rsp_valid && !ghash.rsp_entry[ghash.ENTRY_W-1];

  // DRAM: reads are the page engine's, writes of either, B by the top index bit
  assign dram.ar_valid = page_dram.ar_valid;
  assign dram.ar_idx = page_dram.ar_idx;
  assign dram.ar_line = page_dram.ar_line;
  assign page_dram.ar_ready = dram.ar_ready;
  assign page_dram.r_valid = dram.r_valid;
  assign page_dram.r_idx = dram.r_idx;
  assign page_dram.r_data = dram.r_data;
  assign page_dram.r_resp = dram.r_resp;
  assign page_dram.r_poison = dram.r_poison;

  assign dram.w_valid = page_dram.w_valid || build_dram.w_valid;
  assign dram.w_idx = page_dram.w_valid ? page_dram.w_idx : build_dram.w_idx;
  assign dram.w_line = page_dram.w_valid ? page_dram.w_line : build_dram.w_line;
  assign dram.w_data = page_dram.w_valid ? page_dram.w_data : build_dram.w_data;
  assign dram.w_strb = page_dram.w_valid ? page_dram.w_strb : build_dram.w_strb;
  assign dram.w_poison = page_dram.w_valid ? page_dram.w_poison : build_dram.w_poison;
  assign page_dram.w_ready = dram.w_ready;
  assign build_dram.w_ready = dram.w_ready && !page_dram.w_valid;

  assign page_dram.b_valid = dram.b_valid && dram.b_idx[SME_DRAM_IDX_W-1];
  assign build_dram.b_valid = dram.b_valid && !dram.b_idx[SME_DRAM_IDX_W-1];
  assign page_dram.b_idx = dram.b_idx;
  assign build_dram.b_idx = dram.b_idx;
  assign page_dram.b_resp = dram.b_resp;
  assign build_dram.b_resp = dram.b_resp;
  assign build_dram.ar_ready = 1'b0;
  assign build_dram.r_valid = 1'b0;
  assign build_dram.r_idx = '0;
  assign build_dram.r_data = '0;
  assign build_dram.r_resp = SME_RESP_OKAY;
  assign build_dram.r_poison = 1'b0;

  sme_rekey_wr #(
      .COUNT_W(COUNT_W)
  ) u_writer (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .issue_line  (next_line),
      .result_valid(build_aes_rsp),
      .result_data (aes.rsp_data),
      .hash_tag    (hash_tag),
      .room        (room),
      .idle        (writer_idle),
      .write_error (write_error),
      .clear_error (build_go),
      .dram        (build_dram)
  );

endmodule
