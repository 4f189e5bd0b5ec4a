// Assertions on the register block, bound into every sme_csr
module sme_csr_chk
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic run,

    input logic [11:0] paddr,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [ 1:0] pwdata,
    input logic        pstrb,
    input logic        pready,
    input logic [31:0] prdata,
    input logic        pslverr,
    input logic        irq,

    input sme_cfg_t cfg,

    input logic           log_in_valid,
    input sme_log_class_e log_in_class,
    input sme_line_t      log_in_line,
    input sme_keyid_t     log_in_keyid,
    input logic           log_trk_valid,
    input sme_log_class_e log_trk_class,
    input sme_line_t      log_trk_line,
    input sme_keyid_t     log_trk_keyid,
    input logic           log_meta_valid,
    input sme_log_class_e log_meta_class,
    input sme_line_t      log_meta_line,
    input sme_keyid_t     log_meta_keyid,

    input logic build_start,
    input logic build_done,
    input logic build_failed,
    input logic internal_fresh,
    input logic gcm_any,
    input logic internal_commit,
    input logic lockdown_en,

    input logic                  cfg_lock,
    input logic           [ 1:0] irq_status,
    input logic           [ 1:0] irq_enable,
    input logic                  log_pop,
    input logic           [ 4:0] log_count,
    input logic           [15:0] log_lost_count,
    input logic                  log_head_valid,
    input sme_log_class_e        log_head_class,
    input sme_line_t             log_head_line,
    input sme_keyid_t            log_head_keyid,

          sme_stat_if.csr stat,
    input logic           stat_clear
);

  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned LOST_MAX = 65535;
  localparam int unsigned ENTRY_W = 4 + SME_LINE_W + SME_KEYID_W;
  localparam logic [31:0] ID_VALUE = 32'h534D_4501;
  localparam int unsigned STAT_SLOTS = 29;
  localparam int unsigned STAT_ERR_FIRST = 17;

  logic                          access;
  logic                          mapped;
  int unsigned                   region_log2;
  logic                          region_legal;
  logic            [ENTRY_W-1:0] log_model        [         $];
  int unsigned                   lost_model;
  logic            [ENTRY_W-1:0] head_expected;
  longint unsigned               prot_start;
  longint unsigned               meta_start;
  longint unsigned               prot_size;
  // Only the region fields and the build and lockdown flags are compared
  /* verilator lint_off UNUSEDSIGNAL */
  sme_cfg_t                      cfg_before;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          lock_before;
  logic                          irq_expected;
  logic                          build_allowed;
  logic                          build_conditions;
  logic                          decided_build;
  logic                          decided_busy;
  logic            [       31:0] decided_stat;
  logic            [       31:0] stat_expected;
  logic                          lock_event;

  // Statistics by offset slot from 0x080; the registers show a clock's events two clocks later
  logic            [       31:0] stat_model       [STAT_SLOTS];
  logic            [       31:0] stat_shown       [STAT_SLOTS];
  int unsigned                   stat_step        [STAT_SLOTS];
  logic                          stat_cleared;
  logic                          stat_read;
  int unsigned                   stat_slot;
  logic                          stat_slot_used;

  assign access = psel && penable && pready;

  // Classes that lock integrity mode down
  function automatic logic locks(sme_log_class_e log_class);
    return (log_class == SME_LOG_EVICT_FAIL) || (lockdown_en && (log_class inside {
        SME_LOG_DATA_TAG, SME_LOG_CTR_TAG, SME_LOG_NODE_TAG}));
  endfunction

  assign mapped = paddr inside {12'h000, 12'h004, 12'h008, 12'h010, 12'h014, 12'h018, 12'h01C,
                                12'h020, 12'h024, 12'h040, 12'h044, 12'h048, 12'h04C, 12'h050,
                                12'h060, 12'h064, 12'h070} || (stat_read && stat_slot_used);

  // Region rules, recomputed from byte addresses
  always_comb begin
    region_log2 = sme_region_log2(cfg.prot_size_sel);
    prot_start = longint'(cfg.prot_base) << 30;
    meta_start = longint'(cfg.meta_base) << 28;
    prot_size = 64'd1 << region_log2;
    region_legal = (cfg.prot_size_sel <= 3'd4) && ((prot_start % prot_size) == 0)
        && ((meta_start % (prot_size / 4)) == 0)
        && ((meta_start + prot_size / 4 <= prot_start) || (meta_start >= prot_start + prot_size));
  end

  // Values one cycle back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_before    <= '0;
      lock_before   <= 1'b0;
      irq_expected  <= 1'b0;
      decided_build <= 1'b0;
      decided_busy  <= 1'b0;
      decided_stat  <= '0;
    end else begin
      cfg_before    <= cfg;
      lock_before   <= cfg_lock;
      irq_expected  <= |(irq_status & irq_enable);
      decided_build <= build_conditions;
      decided_busy  <= cfg.building || gcm_any;
      decided_stat  <= stat_expected;
    end
  end

  // Log queue model
  always_comb begin
    head_expected = (log_model.size() != 0) ? log_model[0] : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_model.delete();
      lost_model <= 0;
    end else begin
      int unsigned room;
      int unsigned lost_now;
      room = LOG_DEPTH - log_model.size();
      lost_now = 0;
      if (log_pop && (log_model.size() != 0)) begin
        void'(log_model.pop_front());
      end
      if (log_in_valid) begin
        if (room != 0) begin
          log_model.push_back({log_in_class, log_in_line, log_in_keyid});
          room = room - 1;
        end else begin
          lost_now = lost_now + 1;
        end
      end
      if (log_trk_valid) begin
        if (room != 0) begin
          log_model.push_back({log_trk_class, log_trk_line, log_trk_keyid});
          room = room - 1;
        end else begin
          lost_now = lost_now + 1;
        end
      end
      if (log_meta_valid) begin
        if (room != 0) begin
          log_model.push_back({log_meta_class, log_meta_line, log_meta_keyid});
        end else begin
          lost_now = lost_now + 1;
        end
      end
      lost_model <= (lost_model + lost_now > LOST_MAX) ? LOST_MAX : lost_model + lost_now;
    end
  end

  // APB
  assert property (@(posedge clk) disable iff (!rst_n) !run |-> !pready);
  assert property (@(posedge clk) disable iff (!rst_n) access && !mapped |-> pslverr);
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && (paddr == 12'h000) |-> prdata == ID_VALUE && !pslverr);
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && mapped && (paddr >= 12'h010) && (paddr <= 12'h024) && cfg_lock
      |-> pslverr);

  // Region configuration
  assert property (@(posedge clk) disable iff (!rst_n) cfg.valid |-> region_legal);
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.valid && cfg_before.valid |-> {cfg.prot_base, cfg.prot_size_sel, cfg.meta_base}
      == {cfg_before.prot_base, cfg_before.prot_size_sel, cfg_before.meta_base});
  assert property (@(posedge clk) disable iff (!rst_n) lock_before |-> cfg_lock);

  // Error log
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(log_count) == log_model.size() && log_head_valid == (log_count != 0));
  assert property (@(posedge clk) disable iff (!rst_n)
      log_head_valid |-> {log_head_class, log_head_line, log_head_keyid} == head_expected);
  assert property (@(posedge clk) disable iff (!rst_n) int'(log_lost_count) == lost_model);

  // Region build: a start only from an accepted BUILD write with every condition met
  // Read data and refusals are decided in the clock before the access completes, from the
  // state of that clock
  assign build_conditions = !cfg_lock && region_legal && internal_fresh && !gcm_any
      && !cfg.building;
  assign build_allowed = access && pwrite && (paddr == 12'h024) && pstrb && pwdata[1]
      && pwdata[0] && decided_build;

  assert property (@(posedge clk) disable iff (!rst_n) build_start |-> build_allowed && !pslverr);
  assert property (@(posedge clk) disable iff (!rst_n) build_allowed |-> build_start);
  assert property (@(posedge clk) disable iff (!rst_n) build_start |=> cfg.building && !cfg.built);
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg.building && cfg.built));
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.building && !cfg_before.building |-> $past(
      build_start
  ));
  assert property (@(posedge clk) disable iff (!rst_n) cfg.built && !cfg_before.built |-> $past(
      build_done && !build_failed
  ));
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg.building && build_done |=> !cfg.building && (cfg.built == !$past(
      build_failed
  )));
  assert property (@(posedge clk) disable iff (!rst_n) internal_commit |=> !cfg.built);
  assert property (@(posedge clk) disable iff (!rst_n) cfg.built |-> cfg.valid);
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (paddr == 12'h024) && decided_busy |-> pslverr);
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> cfg.meta_reads == $past(
      gcm_any || cfg.building
  ));

  // Lockdown: sticky, set by every entry that must lock down, full log or not
  assign lock_event = (log_in_valid && locks(
      log_in_class
  )) || (log_trk_valid && locks(
      log_trk_class
  )) || (log_meta_valid && locks(
      log_meta_class
  ));

  assert property (@(posedge clk) disable iff (!rst_n) cfg_before.lockdown |-> cfg.lockdown);
  assert property (@(posedge clk) disable iff (!rst_n) lock_event |=> cfg.lockdown);
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cfg.lockdown) |-> $past(lock_event));

  // Interrupt
  assert property (@(posedge clk) disable iff (!rst_n) irq == irq_expected);

  // Statistics
  assign stat_read = (paddr >= 12'h080) && (paddr < 12'h0F4) && (paddr[1:0] == 2'd0);
  assign stat_slot = int'(paddr[11:2]) - 32;
  assign stat_slot_used = (stat_slot <= 15) || (stat_slot >= STAT_ERR_FIRST);

  always_comb begin
    for (int unsigned slot = 0; slot < STAT_SLOTS; slot++) stat_step[slot] = 0;
    if (stat.rd_line && stat.rd_mode != SME_MODE_OFF) stat_step[2*(int'(stat.rd_mode)-1)] += 1;
    if (stat.wr_line && stat.wr_mode != SME_MODE_OFF) stat_step[2*(int'(stat.wr_mode)-1)+1] += 1;
    stat_step[6]  = int'(stat.ctr_hit) + int'(stat.mac_hit);
    stat_step[7]  = int'(stat.ctr_miss) + int'(stat.mac_miss);
    stat_step[8]  = int'(stat.walk_start);
    stat_step[9]  = int'(stat.writeback);
    stat_step[10] = int'(stat.rekey_done);
    stat_step[11] = int'(stat.r_poison);
    stat_step[12] = int'(stat.r_slverr) + int'(stat.b_slverr);
    stat_step[13] = int'(stat.pf_issued);
    stat_step[14] = int'(stat.pf_dropped);
    stat_step[15] = int'(stat.pf_used);
    if (log_in_valid && log_in_class != SME_LOG_NONE) stat_step[16+int'(log_in_class)] += 1;
    if (log_trk_valid && log_trk_class != SME_LOG_NONE) stat_step[16+int'(log_trk_class)] += 1;
    if (log_meta_valid && log_meta_class != SME_LOG_NONE) stat_step[16+int'(log_meta_class)] += 1;
  end

  assign stat_expected = (stat_cleared || !stat_read || (stat_slot >= STAT_SLOTS)) ? '0
      : stat_shown[stat_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_cleared <= 1'b0;
      for (int unsigned slot = 0; slot < STAT_SLOTS; slot++) begin
        stat_model[slot] <= '0;
        stat_shown[slot] <= '0;
      end
    end else begin
      stat_cleared <= stat_clear;
      for (int unsigned slot = 0; slot < STAT_SLOTS; slot++) begin
        stat_model[slot] <= stat_clear ? '0 : stat_model[slot] + 32'(stat_step[slot]);
        stat_shown[slot] <= stat_model[slot];
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      stat_clear |-> access && pwrite && (paddr == 12'h070) && pstrb && pwdata[0] && !pslverr);
  assert property (@(posedge clk) disable iff (!rst_n)
      access && pwrite && (paddr == 12'h070) && pstrb && pwdata[0] |-> stat_clear);
  assert property (@(posedge clk) disable iff (!rst_n)
      access && !pwrite && stat_read && stat_slot_used
      |-> !pslverr && prdata == decided_stat);
  assert property (@(posedge clk) disable iff (!rst_n)
      !(stat.ctr_hit && stat.ctr_miss) && !(stat.mac_hit && stat.mac_miss));
  assert property (@(posedge clk) disable iff (!rst_n)
      stat.rd_line |-> stat.rd_mode != SME_MODE_OFF);
  assert property (@(posedge clk) disable iff (!rst_n) stat.wr_line |-> stat.wr_mode != SME_MODE_OFF);

endmodule

bind sme_csr sme_csr_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .run            (run.run),
    .paddr          (apb_paddr),
    .psel           (apb_psel),
    .penable        (apb_penable),
    .pwrite         (apb_pwrite),
    .pwdata         (apb_pwdata[1:0]),
    .pstrb          (apb_pstrb[0]),
    .pready         (apb_pready),
    .prdata         (apb_prdata),
    .pslverr        (apb_pslverr),
    .irq            (irq),
    .cfg            (cfg.cfg),
    .log_in_valid   (log_in.valid),
    .log_in_class   (log_in.log_class),
    .log_in_line    (log_in.line),
    .log_in_keyid   (log_in.keyid),
    .log_trk_valid  (log_trk.valid),
    .log_trk_class  (log_trk.log_class),
    .log_trk_line   (log_trk.line),
    .log_trk_keyid  (log_trk.keyid),
    .log_meta_valid (log_meta.valid),
    .log_meta_class (log_meta.log_class),
    .log_meta_line  (log_meta.line),
    .log_meta_keyid (log_meta.keyid),
    .build_start    (build.start),
    .build_done     (build.done),
    .build_failed   (build.failed),
    .internal_fresh (keyst.internal_fresh),
    .gcm_any        (keyst.gcm_any),
    .internal_commit(keyst.internal_commit),
    .lockdown_en    (lockdown_en),
    .cfg_lock       (cfg_lock),
    .irq_status     (irq_status),
    .irq_enable     (irq_enable),
    .log_pop        (log_pop),
    .log_count      (log_count),
    .log_lost_count (log_lost_count),
    .log_head_valid (log_head_valid),
    .log_head_class (log_head_class),
    .log_head_line  (log_head_line),
    .log_head_keyid (log_head_keyid),
    .stat           (stat),
    .stat_clear     (stat_clear)
);
