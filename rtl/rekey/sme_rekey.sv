// Rekey unit, region build part. A build first holds the metadata cache's invalidation
// request until the cache has drained and dropped everything. It then hashes the all-zero
// AAD once on the GHASH unit, because every counter line and node of a fresh tree has zero
// content, and streams the whole tree (one contiguous range of lines after the MAC lines)
// through the AES data group four J0 blocks at a time. The line writer turns the masks into
// tags and writes one line per clock, and the build is done once every line has its B.
module sme_rekey
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    sme_cfg_if.dst      cfg,
    sme_build_if.rekey  build,
    sme_inval_if.rekey  inval,
    sme_aes_if.client   aes,
    sme_ghash_if.client ghash,
    sme_dram_if.client  dram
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

  sme_rekey_state_e                     state;
  sme_line_t                            next_line;
  logic             [GROUP_COUNT_W-1:0] groups_left;
  logic             [    SME_TAG_W-1:0] hash_tag;
  logic                                 done_q;
  logic                                 failed_q;

  // Line writer
  logic                                 issue;
  logic                                 room;
  logic                                 writer_idle;
  logic                                 write_error;
  logic             [GROUP_COUNT_W-1:0] total_groups;
  sme_line_t                            first_line;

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
          if (build.start) begin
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
          if (ghash.req_ready) begin
            state <= REKEY_HASH_WAIT;
          end
        end

        REKEY_HASH_WAIT: begin
          if (ghash.rsp_valid) begin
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

  // Hash of the all-zero AAD under the internal key
  assign ghash.req_valid = (state == REKEY_HASH_REQ);
  assign ghash.req_meta = 1'b1;
  assign ghash.req_keyid = '0;
  assign ghash.req_internal = 1'b1;
  assign ghash.req_line = '0;
  assign ghash.req_data = '0;
  assign ghash.req_mask = '0;
  assign ghash.req_expect = '0;
  assign ghash.req_entry = '0;

  // Tag masks of four lines per grant, only when the writer has a slot for them
  assign aes.req_valid = (state == REKEY_LINES) && room;
  assign aes.req_keyid = '0;
  assign aes.req_internal = 1'b1;
  assign aes.req_key_sel = SME_KSEL_ENC;
  assign aes.req_tag = '0;
  for (genvar block = 0; block < SME_LINE_BLOCKS; block++) begin : g_j0
    assign aes.req_data[block*SME_BLOCK_W+:SME_BLOCK_W] = meta_j0(
        {next_line[SME_LINE_W-1:GROUP_LOG2], GROUP_LOG2'(block)}
    );
  end

  assign issue = aes.req_valid && aes.req_ready;

  sme_rekey_wr #(
      .COUNT_W(COUNT_W)
  ) u_writer (
      .clk         (clk),
      .rst_n       (rst_n),
      .issue       (issue),
      .issue_line  (next_line),
      .result_valid(aes.rsp_valid),
      .result_data (aes.rsp_data),
      .hash_tag    (hash_tag),
      .room        (room),
      .idle        (writer_idle),
      .write_error (write_error),
      .clear_error (build.start),
      .dram        (dram)
  );

endmodule
