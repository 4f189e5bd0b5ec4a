// Checker of trusted metadata. It keeps an image of every counter line and tree node that
// the engine writes to DRAM and holds each verified MSHR, each install into bank C and each
// walk check against it, so that a line the bus attacker placed can never become trusted.
// At every verification it also requires a passing tag check of that content under the
// version held by a parent that was trusted at the time.
module sme_meta_trust_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned IMAGE_PORTS = 1
) (
    input logic     clk,
    input logic     rst_n,
    input sme_cfg_t cfg,
    input logic     inval_done,

    // Engine writes on the AXI master port
    input logic                       aw_valid,
    input logic                       aw_ready,
    input sme_line_t                  aw_line,
    input logic      [ SME_LEN_W-1:0] aw_len,
    input logic                       w_valid,
    input logic                       w_ready,
    input logic      [SME_DATA_W-1:0] w_data,
    input logic      [SME_STRB_W-1:0] w_strb,

    // Writes seen elsewhere, where there is no AXI master port
    input logic [IMAGE_PORTS-1:0]                 image_valid,
    input logic [IMAGE_PORTS-1:0][SME_LINE_W-1:0] image_line,
    input logic [IMAGE_PORTS-1:0][SME_DATA_W-1:0] image_data,

    // MSHR file
    input sme_mshr_state_e                 mshr_state     [SME_MSHRS],
    input sme_line_t                       mshr_line      [SME_MSHRS],
    input logic            [SME_MSHRS-1:0] mshr_mac,
    input sme_data_t                       mshr_data      [SME_MSHRS],
    input logic            [SME_MSHRS-1:0] mshr_dirty,
    input logic                            mshr_bump,
    input sme_mshr_idx_t                   mshr_bump_idx,
    input logic            [          2:0] mshr_bump_slot,
    input logic                            mshr_minor,
    input sme_mshr_idx_t                   mshr_minor_idx,
    input logic            [          5:0] mshr_minor_slot,
    input logic            [          5:0] mshr_minor_new,

    sme_walk_if.cache walk,

    // Demand walk checks: mask lane requests and metadata GHASH
    input logic                            aes_take,
    input sme_block_t                      aes_j0,
    input logic       [SME_CHECK_ID_W-1:0] aes_id,
    input logic                            ghash_take,
    input sme_line_t                       ghash_line,
    input sme_data_t                       ghash_data,
    input logic       [SME_CHECK_ID_W-1:0] ghash_id,
    input logic                            ghash_rsp_valid,
    input logic       [SME_CHECK_ID_W-1:0] ghash_rsp_id,
    input logic                            ghash_rsp_match,

    // On-chip top and its pending eviction bump
    input sme_version_t                 top_version   [SME_TOP_VERSIONS],
    input logic                         top_bump_valid,
    input logic         [SME_TOP_W-1:0] top_bump_index,
    input sme_version_t                 top_bump_value
);

  sme_geom_t geom;
  sme_line_t tree_first;
  sme_line_t tree_end;
  always_comb begin
    geom = sme_geom_of(cfg);
    tree_first = geom.level_base[0];
    tree_end = geom.mac_base + ((geom.index_mask + 1'b1) >> 2);
  end

  function automatic logic is_tree(sme_line_t line);
    return line >= tree_first && line < tree_end;
  endfunction

  function automatic sme_data_t merge(sme_data_t old_data, sme_data_t new_data, sme_strb_t strb);
    sme_data_t merged;
    merged = old_data;
    for (int unsigned b = 0; b < SME_STRB_W; b++) begin
      if (strb[b]) merged[8*b+:8] = new_data[8*b+:8];
    end
    return merged;
  endfunction

  // ---------------------------------------------------------------------------------
  // Model state

  // Last content written to DRAM by the engine, and the content of every installed line
  sme_data_t image[sme_line_t];
  sme_data_t cached[sme_line_t];

  // AXI write pairing
  sme_line_t aw_queue[$];
  sme_data_t w_queue[$];
  sme_strb_t w_strb_queue[$];

  // Verified MSHR copies: the image at verification plus the bumps taken since
  logic [SME_MSHRS-1:0] trusted;
  logic [SME_MSHRS-1:0] bumped;
  sme_data_t expected[SME_MSHRS];
  logic [SME_WALK_W-1:0] owner_walk[SME_MSHRS];
  sme_level_t owner_level[SME_MSHRS];

  // Demand walks and their checks
  sme_page_t walk_page[SME_WALKS];
  sme_level_t walk_levels[SME_WALKS];
  logic [SME_CHAIN-1:0][SME_MSHR_W-1:0] walk_mshr[SME_WALKS];
  sme_anchor_e walk_anchor[SME_WALKS];
  sme_mshr_idx_t walk_amshr[SME_WALKS];
  sme_version_t walk_version[SME_WALKS];
  sme_block_t check_j0[SME_WALKS][SME_CHAIN];
  sme_line_t check_line[SME_WALKS][SME_CHAIN];
  sme_data_t check_data[SME_WALKS][SME_CHAIN];
  logic [SME_CHAIN-1:0] check_issued[SME_WALKS];
  logic [SME_CHAIN-1:0] check_hashed[SME_WALKS];
  logic [SME_CHAIN-1:0] check_done[SME_WALKS];
  logic [SME_CHAIN-1:0] check_pass[SME_WALKS];

  // Install in flight and eviction bump in flight
  logic install_wait;
  sme_mshr_idx_t install_idx;

  // The bank reads an installed line in the clock after its ack, when a bump of the pass
  // ahead of it has landed
  logic content_check;
  sme_mshr_idx_t content_idx;
  sme_line_t content_line;
  sme_data_t content_expected;

  // Event counts, printed at the end of the run. They run on across resets, so they start
  // from their declared value instead of a reset.
  /* verilator lint_off PROCASSINIT */
  longint unsigned count_image = 0;
  longint unsigned count_verify = 0;
  longint unsigned count_install = 0;
  longint unsigned count_install_dirty = 0;
  longint unsigned count_bump = 0;
  longint unsigned count_anchor_way = 0;
  longint unsigned count_anchor_mshr = 0;
  longint unsigned count_anchor_top = 0;
  /* verilator lint_on PROCASSINIT */

  // ---------------------------------------------------------------------------------
  // Rules

  function automatic logic parent_trusted(sme_line_t parent);
    if (cached.exists(parent)) return 1'b1;
    for (int unsigned y = 0; y < SME_MSHRS; y++) begin
      if (trusted[y] && mshr_state[y] == SME_MSHR_VERIFIED && mshr_line[y] == parent) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One verified level: its content is the image, it passed its own tag check, and that
  // check used the version held by a trusted parent
  task automatic check_verify(int unsigned x, logic [SME_MSHRS-1:0] verify_now);
    int unsigned  w;
    int unsigned  k;
    sme_line_t    line;
    sme_version_t version;
    int unsigned  parent;

    w = int'(owner_walk[x]);
    k = int'(owner_level[x]);
    line = mshr_line[x];

    assert (!mshr_mac[x])
    else $error("MAC MSHR %0d verified by a walk", x);
    assert (line == sme_chain_line(geom, walk_page[w], k))
    else $error("MSHR %0d line %h is not level %0d of walk %0d", x, line, k, w);
    assert (image.exists(line))
    else $error("line %h verified but never written by the engine", line);
    if (image.exists(line)) begin
      assert (mshr_data[x] == image[line])
      else $error("line %h verified with content other than its last DRAM write", line);
    end

    assert (check_done[w][k] && check_pass[w][k])
    else $error("line %h (walk %0d level %0d) verified without a passing tag check", line, w, k);
    assert (check_hashed[w][k] && check_line[w][k] == line && check_data[w][k] == mshr_data[x])
    else $error("line %h verified, but its tag check was made on other content", line);

    if (sme_level_t'(k + 1) < walk_levels[w]) begin
      parent = int'(walk_mshr[w][k+1]);
      assert (verify_now[parent] || (trusted[parent] && mshr_state[parent] == SME_MSHR_VERIFIED))
      else $error("line %h verified under an untrusted parent in MSHR %0d", line, parent);
      version = sme_node_version(mshr_data[parent], sme_child_slot(walk_page[w], k));
    end else if (walk_anchor[w] == SME_ANCHOR_MSHR) begin
      parent = int'(walk_amshr[w]);
      assert (trusted[parent] && mshr_state[parent] == SME_MSHR_VERIFIED)
      else $error("line %h verified under anchor MSHR %0d, which is not trusted", line, parent);
      version = sme_node_version(mshr_data[parent], sme_child_slot(walk_page[w], k));
    end else begin
      version = walk_version[w];
    end
    assert (check_issued[w][k] && check_j0[w][k] == sme_meta_j0(line, version))
    else
      $error("line %h checked under a version other than its trusted parent's (%h)", line, version);
  endtask

  // ---------------------------------------------------------------------------------
  // Bookkeeping

  logic [SME_MSHRS-1:0] verify_now;
  assign verify_now = walk.mshr_verify;

  // verilator lint_off BLKSEQ
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      w_strb_queue.delete();
      cached.delete();
      trusted = '0;
      bumped = '0;
      install_wait = 1'b0;
      content_check = 1'b0;
      for (int unsigned w = 0; w < SME_WALKS; w++) begin
        check_issued[w] = '0;
        check_hashed[w] = '0;
        check_done[w]   = '0;
        check_pass[w]   = '0;
      end
    end else begin

      if (content_check) begin
        assert (mshr_data[content_idx] == content_expected)
        else $error("line %h installed with content other than its image and bumps", content_line);
        content_check = 1'b0;
      end

      // Engine writes
      if (aw_valid && aw_ready) begin
        assert (aw_len == '0)
        else $error("master port burst of %0d lines", aw_len + 1'b1);
        aw_queue.push_back(aw_line);
      end
      if (w_valid && w_ready) begin
        w_queue.push_back(w_data);
        w_strb_queue.push_back(w_strb);
      end
      while (aw_queue.size() != 0 && w_queue.size() != 0) begin
        sme_line_t line;
        sme_data_t data;
        sme_strb_t strb;
        line = aw_queue.pop_front();
        data = w_queue.pop_front();
        strb = w_strb_queue.pop_front();
        if (is_tree(line)) begin
          image[line] = merge(image.exists(line) ? image[line] : '0, data, strb);
          count_image++;
        end
      end
      for (int unsigned p = 0; p < IMAGE_PORTS; p++) begin
        if (image_valid[p] && is_tree(image_line[p])) begin
          image[image_line[p]] = image_data[p];
          count_image++;
        end
      end

      // A verified copy changes only by the bumps of eviction walks
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (trusted[x]) begin
          assert (mshr_data[x] == expected[x])
          else $error("verified MSHR %0d (line %h) changed other than by a bump", x, mshr_line[x]);
        end
      end

      // Walk starts
      if (walk.start_valid) begin
        logic      [SME_WALK_W-1:0] w;
        sme_line_t                  anchor_line;
        w = walk.start_walk;
        walk_page[w] = walk.start_page;
        walk_levels[w] = walk.start_levels;
        walk_mshr[w] = walk.start_mshr;
        walk_anchor[w] = walk.start_anchor;
        walk_amshr[w] = walk.start_anchor_mshr;
        check_issued[w] = '0;
        check_hashed[w] = '0;
        check_done[w] = '0;
        check_pass[w] = '0;
        for (int unsigned k = 0; k < SME_CHAIN; k++) begin
          if (sme_level_t'(k) < walk.start_levels) begin
            owner_walk[walk.start_mshr[k]]  = w;
            owner_level[walk.start_mshr[k]] = sme_level_t'(k);
          end
        end
        anchor_line = sme_chain_line(geom, walk.start_page, int'(walk.start_levels));
        case (walk.start_anchor)
          SME_ANCHOR_TOP: begin
            assert (walk.start_levels == geom.levels + 1'b1)
            else $error("walk of page %h anchored on the top below the top level", walk.start_page);
            walk_version[w] = top_version[SME_TOP_W'(walk.start_page>>(3*geom.levels))];
            if (top_bump_valid &&
                top_bump_index == SME_TOP_W'(walk.start_page >> (3 * geom.levels))) begin
              walk_version[w] = top_bump_value;
            end
            count_anchor_top++;
          end
          SME_ANCHOR_WAY: begin
            walk_version[w] = walk.start_version;
            assert (cached.exists(anchor_line))
            else $error("walk anchored on line %h, which was never installed", anchor_line);
            if (cached.exists(anchor_line)) begin
              assert (walk.start_version == sme_node_version(
                  cached[anchor_line], sme_child_slot(walk.start_page, int'(walk.start_levels) - 1)
              ))
              else $error("walk anchored on line %h with a version it does not hold", anchor_line);
            end
            count_anchor_way++;
          end
          default: begin
            assert (mshr_line[walk.start_anchor_mshr] == anchor_line)
            else
              $error("walk anchored on MSHR %0d, which holds another line", walk.start_anchor_mshr);
            count_anchor_mshr++;
          end
        endcase
      end

      // Demand walk checks, on ids {00, walk, level}
      if (aes_take && aes_id[7:6] == 2'b00) begin
        check_j0[aes_id[3+:SME_WALK_W]][aes_id[2:0]] = aes_j0;
        check_issued[aes_id[3+:SME_WALK_W]][aes_id[2:0]] = 1'b1;
      end
      if (ghash_take && ghash_id[7:6] == 2'b00) begin
        check_line[ghash_id[3+:SME_WALK_W]][ghash_id[2:0]]   = ghash_line;
        check_data[ghash_id[3+:SME_WALK_W]][ghash_id[2:0]]   = ghash_data;
        check_hashed[ghash_id[3+:SME_WALK_W]][ghash_id[2:0]] = 1'b1;
      end
      if (ghash_rsp_valid && ghash_rsp_id[7:6] == 2'b00) begin
        check_done[ghash_rsp_id[3+:SME_WALK_W]][ghash_rsp_id[2:0]] = 1'b1;
        check_pass[ghash_rsp_id[3+:SME_WALK_W]][ghash_rsp_id[2:0]] = ghash_rsp_match;
      end

      // Verifications
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (verify_now[x]) begin
          check_verify(x, verify_now);
          count_verify++;
        end
      end
      for (int unsigned x = 0; x < SME_MSHRS; x++) begin
        if (verify_now[x]) begin
          trusted[x]  = 1'b1;
          bumped[x]   = 1'b0;
          expected[x] = mshr_data[x];
        end
        if (walk.mshr_fail[x]) trusted[x] = 1'b0;
      end

      // Bumps of eviction walks, in a verified MSHR copy or in a cached line
      if (mshr_bump) begin
        assert (trusted[mshr_bump_idx])
        else $error("MSHR %0d bumped before it was verified", mshr_bump_idx);
        expected[mshr_bump_idx] = sme_node_bump(expected[mshr_bump_idx], mshr_bump_slot);
        bumped[mshr_bump_idx]   = 1'b1;
        count_bump++;
      end

      // Minors that a verified counter line's wait list took from the copy
      if (mshr_minor) begin
        assert (trusted[mshr_minor_idx])
        else $error("MSHR %0d answered before it was verified", mshr_minor_idx);
        expected[mshr_minor_idx][SME_MINOR_W*mshr_minor_slot+:SME_MINOR_W] = mshr_minor_new;
        bumped[mshr_minor_idx] = 1'b1;
      end
      if (walk.bump_rsp_valid && walk.bump_rsp_status == SME_BUMP_OK) begin
        sme_line_t parent;
        logic [2:0] slot;
        parent = sme_chain_line(geom, walk.bump_rsp_page, int'(walk.bump_rsp_anchor));
        slot   = sme_child_slot(walk.bump_rsp_page, int'(walk.bump_rsp_anchor) - 1);
        if (cached.exists(parent)) begin
          cached[parent][SME_VERSION_W*slot+:SME_VERSION_W] = walk.bump_rsp_version;
        end
      end

      // Installs: a trusted copy, unchanged but for its bumps, under a trusted parent
      if (walk.install_valid && walk.install_ready) begin
        install_wait = 1'b1;
        install_idx  = walk.install_mshr;
      end
      if (walk.install_nack) install_wait = 1'b0;
      if (walk.install_ack) begin
        sme_line_t line;
        sme_line_t parent;
        int unsigned k;
        logic [SME_WALK_W-1:0] w;
        line = mshr_line[install_idx];
        k = int'(owner_level[install_idx]);
        w = owner_walk[install_idx];
        assert (install_wait)
        else $error("install acknowledged without a request");
        assert (trusted[install_idx] && mshr_state[install_idx] == SME_MSHR_VERIFIED)
        else
          $error(
              "line %h installed from MSHR %0d without a checked verification", line, install_idx
          );
        content_check = 1'b1;
        content_idx = install_idx;
        content_line = line;
        content_expected = expected[install_idx];
        assert (mshr_dirty[install_idx] == bumped[install_idx])
        else $error("line %h installed with a dirty bit that does not match its bumps", line);
        if (sme_level_t'(k) < geom.levels) begin
          parent = sme_chain_line(geom, walk_page[w], k + 1);
          assert (parent_trusted(parent))
          else $error("line %h installed while its parent %h is not trusted", line, parent);
        end
        cached[line] = expected[install_idx];
        trusted[install_idx] = 1'b0;
        install_wait = 1'b0;
        count_install++;
        if (mshr_dirty[install_idx]) count_install_dirty++;
      end
    end

    // A region build starts from an empty cache and rewrites the whole tree
    if (inval_done) begin
      image.delete();
      cached.delete();
      trusted = '0;
    end
  end
  // verilator lint_on BLKSEQ

  final begin
    $display(
        "META_TRUST %m: %0d image writes, %0d verified lines, %0d installs (%0d dirty), %0d MSHR bumps, walk anchors %0d way %0d MSHR %0d top",
        count_image, count_verify, count_install, count_install_dirty, count_bump,
        count_anchor_way, count_anchor_mshr, count_anchor_top);
  end

endmodule

bind sme_top sme_meta_trust_chk u_meta_trust_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg_bus.cfg),
    .inval_done     (inval_bus.done),
    .aw_valid       (m_axi_awvalid),
    .aw_ready       (m_axi_awready),
    .aw_line        (m_axi_awaddr[sme_pkg::SME_ADDR_W-1:sme_pkg::SME_LINE_OFS_W]),
    .aw_len         (m_axi_awlen),
    .w_valid        (m_axi_wvalid),
    .w_ready        (m_axi_wready),
    .w_data         (m_axi_wdata),
    .w_strb         (m_axi_wstrb),
    .image_valid    (1'b0),
    .image_line     ('0),
    .image_data     ('0),
    .mshr_state     (u_mcache.u_mshr.state),
    .mshr_line      (u_mcache.u_mshr.line),
    .mshr_mac       (u_mcache.u_mshr.mac),
    .mshr_data      (u_mcache.u_mshr.data),
    .mshr_dirty     (u_mcache.u_mshr.dirty),
    .mshr_bump      (u_mcache.u_mshr.bump_land),
    .mshr_bump_idx  (u_mcache.u_mshr.bump_land_idx),
    .mshr_bump_slot (u_mcache.u_mshr.bump_land_slot),
    .mshr_minor     (u_mcache.u_mshr.c_write),
    .mshr_minor_idx (u_mcache.u_mshr.c_write_idx),
    .mshr_minor_slot(u_mcache.u_mshr.c_write_slot),
    .mshr_minor_new (u_mcache.u_mshr.c_write_minor),
    .walk           (walk_bus),
    .aes_take       (aes_meta_bus.req_valid && aes_meta_bus.req_ready),
    .aes_j0         (aes_meta_bus.req_data),
    .aes_id         (aes_meta_bus.req_tag),
    .ghash_take     (ghash_meta_bus.req_valid && ghash_meta_bus.req_ready),
    .ghash_line     (ghash_meta_bus.req_line),
    .ghash_data     (ghash_meta_bus.req_data),
    .ghash_id       (ghash_meta_bus.req_entry),
    .ghash_rsp_valid(ghash_meta_bus.rsp_valid),
    .ghash_rsp_id   (ghash_meta_bus.rsp_entry),
    .ghash_rsp_match(ghash_meta_bus.rsp_match),
    .top_version    (u_walk.u_top.top),
    .top_bump_valid (u_walk.u_top.pend),
    .top_bump_index (u_walk.u_top.pend_idx),
    .top_bump_value (u_walk.u_top.pend_version)
);
