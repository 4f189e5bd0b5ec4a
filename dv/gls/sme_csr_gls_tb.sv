// Directed APB and event traffic for sme_csr, with every output traced once per clock
`timescale 1ns / 1ps

module sme_csr_gls_tb;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned DRIVE_DELAY = 2;
  localparam int unsigned EVENT_DELAY = 3;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TRACE_FROM = 2;
  localparam int unsigned LINE_W = 34;
  localparam int unsigned KEYID_W = 7;
  localparam int unsigned CLASS_W = 4;
  localparam int unsigned MODE_W = 2;
  localparam int unsigned CFG_W = 30;
  localparam int unsigned LOG_CLASSES = 11;
  localparam logic [31:0] LFSR_TAPS = 32'h04C1_1DB7;

  // Register offsets
  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CTRL = 12'h004;
  localparam logic [11:0] REG_STATUS = 12'h008;
  localparam logic [11:0] REG_PROT_BASE_LO = 12'h010;
  localparam logic [11:0] REG_PROT_BASE_HI = 12'h014;
  localparam logic [11:0] REG_PROT_SIZE = 12'h018;
  localparam logic [11:0] REG_META_BASE_LO = 12'h01C;
  localparam logic [11:0] REG_META_BASE_HI = 12'h020;
  localparam logic [11:0] REG_REGION_CTRL = 12'h024;
  localparam logic [11:0] REG_LOG_STATUS = 12'h040;
  localparam logic [11:0] REG_LOG_ADDR_LO = 12'h044;
  localparam logic [11:0] REG_LOG_INFO = 12'h04C;
  localparam logic [11:0] REG_LOG_POP = 12'h050;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [11:0] REG_STAT_CTRL = 12'h070;
  localparam logic [11:0] REG_LAST = 12'h0FC;

  logic                 clk = 1'b0;
  logic                 rst_n;

  // APB
  logic [         11:0] apb_paddr;
  logic                 apb_psel;
  logic                 apb_penable;
  logic                 apb_pwrite;
  logic [         31:0] apb_pwdata;
  logic [          3:0] apb_pstrb;
  logic [          2:0] apb_pprot;
  logic                 apb_pready;
  logic [         31:0] apb_prdata;
  logic                 apb_pslverr;
  logic                 irq;

  // Engine side
  logic                 run;
  logic [    CFG_W-1:0] cfg;
  logic                 keyst_internal_fresh;
  logic                 keyst_gcm_any;
  logic                 keyst_internal_commit;
  logic                 keyst_build_start;
  logic                 build_start;
  logic                 build_done;
  logic                 build_failed;
  logic [          2:0] log_valid;
  logic [  CLASS_W-1:0] log_class         [3];
  logic [   LINE_W-1:0] log_line          [3];
  logic [  KEYID_W-1:0] log_keyid         [3];
  logic [          1:0] stat_lines;
  logic [   MODE_W-1:0] stat_rd_mode;
  logic [   MODE_W-1:0] stat_wr_mode;
  logic [         12:0] stat_events;

  logic                 events_on;
  logic                 tracing;
  logic [         31:0] lfsr;
  integer               trace;
  integer               cycle;
  integer               unknown_samples;
  logic                 started_unknown;
  string                trace_name;

  always #HALF_PERIOD clk = ~clk;

  // Design under test
`ifdef SME_GLS
  sme_csr u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_paddr               (apb_paddr),
      .apb_psel                (apb_psel),
      .apb_penable             (apb_penable),
      .apb_pwrite              (apb_pwrite),
      .apb_pwdata              (apb_pwdata),
      .apb_pstrb               (apb_pstrb),
      .apb_pprot               (apb_pprot),
      .apb_pready              (apb_pready),
      .apb_prdata              (apb_prdata),
      .apb_pslverr             (apb_pslverr),
      .irq                     (irq),
      .\run.run                (run),
      .\cfg.cfg                (cfg),
      .\stat.rd_line           (stat_lines[0]),
      .\stat.rd_mode           (stat_rd_mode),
      .\stat.wr_line           (stat_lines[1]),
      .\stat.wr_mode           (stat_wr_mode),
      .\stat.r_poison          (stat_events[0]),
      .\stat.r_slverr          (stat_events[1]),
      .\stat.b_slverr          (stat_events[2]),
      .\stat.ctr_hit           (stat_events[3]),
      .\stat.ctr_miss          (stat_events[4]),
      .\stat.mac_hit           (stat_events[5]),
      .\stat.mac_miss          (stat_events[6]),
      .\stat.walk_start        (stat_events[7]),
      .\stat.writeback         (stat_events[8]),
      .\stat.rekey_done        (stat_events[9]),
      .\stat.pf_issued         (stat_events[10]),
      .\stat.pf_dropped        (stat_events[11]),
      .\stat.pf_used           (stat_events[12]),
      .\keyst.internal_fresh   (keyst_internal_fresh),
      .\keyst.gcm_any          (keyst_gcm_any),
      .\keyst.internal_commit  (keyst_internal_commit),
      .\keyst.build_start      (keyst_build_start),
      .\build.start            (build_start),
      .\build.done             (build_done),
      .\build.failed           (build_failed),
      .\log_in.valid           (log_valid[0]),
      .\log_in.log_class       (log_class[0]),
      .\log_in.line            (log_line[0]),
      .\log_in.keyid           (log_keyid[0]),
      .\log_trk.valid          (log_valid[1]),
      .\log_trk.log_class      (log_class[1]),
      .\log_trk.line           (log_line[1]),
      .\log_trk.keyid          (log_keyid[1]),
      .\log_meta.valid         (log_valid[2]),
      .\log_meta.log_class     (log_class[2]),
      .\log_meta.line          (log_line[2]),
      .\log_meta.keyid         (log_keyid[2])
  );
`else
  sme_run_if run_bus ();
  sme_cfg_if cfg_bus ();
  sme_build_if build_bus ();
  sme_keyst_if keyst_bus ();
  sme_log_if log_in_bus ();
  sme_log_if log_trk_bus ();
  sme_log_if log_meta_bus ();
  sme_stat_if stat_bus ();

  assign run_bus.run = run;
  assign cfg = cfg_bus.cfg;
  assign build_start = build_bus.start;
  assign build_bus.done = build_done;
  assign build_bus.failed = build_failed;
  assign keyst_bus.internal_fresh = keyst_internal_fresh;
  assign keyst_bus.gcm_any = keyst_gcm_any;
  assign keyst_bus.internal_commit = keyst_internal_commit;
  assign keyst_build_start = keyst_bus.build_start;
  assign log_in_bus.valid = log_valid[0];
  assign log_in_bus.log_class = sme_pkg::sme_log_class_e'(log_class[0]);
  assign log_in_bus.line = log_line[0];
  assign log_in_bus.keyid = log_keyid[0];
  assign log_trk_bus.valid = log_valid[1];
  assign log_trk_bus.log_class = sme_pkg::sme_log_class_e'(log_class[1]);
  assign log_trk_bus.line = log_line[1];
  assign log_trk_bus.keyid = log_keyid[1];
  assign log_meta_bus.valid = log_valid[2];
  assign log_meta_bus.log_class = sme_pkg::sme_log_class_e'(log_class[2]);
  assign log_meta_bus.line = log_line[2];
  assign log_meta_bus.keyid = log_keyid[2];
  assign stat_bus.rd_line = stat_lines[0];
  assign stat_bus.rd_mode = sme_pkg::sme_mode_e'(stat_rd_mode);
  assign stat_bus.wr_line = stat_lines[1];
  assign stat_bus.wr_mode = sme_pkg::sme_mode_e'(stat_wr_mode);
  assign stat_bus.r_poison = stat_events[0];
  assign stat_bus.r_slverr = stat_events[1];
  assign stat_bus.b_slverr = stat_events[2];
  assign stat_bus.ctr_hit = stat_events[3];
  assign stat_bus.ctr_miss = stat_events[4];
  assign stat_bus.mac_hit = stat_events[5];
  assign stat_bus.mac_miss = stat_events[6];
  assign stat_bus.walk_start = stat_events[7];
  assign stat_bus.writeback = stat_events[8];
  assign stat_bus.rekey_done = stat_events[9];
  assign stat_bus.pf_issued = stat_events[10];
  assign stat_bus.pf_dropped = stat_events[11];
  assign stat_bus.pf_used = stat_events[12];

  sme_csr u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_paddr  (apb_paddr),
      .apb_psel   (apb_psel),
      .apb_penable(apb_penable),
      .apb_pwrite (apb_pwrite),
      .apb_pwdata (apb_pwdata),
      .apb_pstrb  (apb_pstrb),
      .apb_pprot  (apb_pprot),
      .apb_pready (apb_pready),
      .apb_prdata (apb_prdata),
      .apb_pslverr(apb_pslverr),
      .irq        (irq),
      .run        (run_bus),
      .cfg        (cfg_bus),
      .build      (build_bus),
      .keyst      (keyst_bus),
      .log_in     (log_in_bus),
      .log_trk    (log_trk_bus),
      .log_meta   (log_meta_bus),
      .stat       (stat_bus)
  );
`endif

  // Output trace, sampled mid-cycle while the inputs are steady
  always @(negedge clk) begin
    if (tracing) begin
      $fwrite(trace, "%0d %b %h %b %b %h %b %b\n", cycle, apb_pready, apb_prdata, apb_pslverr,
              irq, cfg, build_start, keyst_build_start);
      if ((^{apb_pready, apb_prdata, apb_pslverr, irq, cfg, build_start, keyst_build_start}) === 1'bx)
          begin
        unknown_samples = unknown_samples + 1;
      end
      cycle = cycle + 1;
    end
  end

  function automatic logic [31:0] lfsr_next(input logic [31:0] value);
    return {value[30:0], 1'b0} ^ (value[31] ? LFSR_TAPS : 32'd0);
  endfunction

  task automatic step();
    @(posedge clk);
    #DRIVE_DELAY;
  endtask

  // Log entries and statistics events, a few per clock while events_on is set. They are
  // driven a step after the main sequence, so that both simulators see the same events_on.
  always @(posedge clk) begin
    #EVENT_DELAY;
    if (events_on) begin
      lfsr = lfsr_next(lfsr);
      stat_lines = lfsr[1:0];
      stat_rd_mode = lfsr[3:2];
      stat_wr_mode = lfsr[5:4];
      stat_events = lfsr[18:6];
      for (int source = 0; source < 3; source++) begin
        lfsr = lfsr_next(lfsr);
        log_valid[source] = (lfsr[4:0] == 5'd0);
        log_class[source] = CLASS_W'(lfsr[12:5] % LOG_CLASSES + 1);
        log_line[source] = {lfsr[31:14], lfsr[15:0]};
        log_keyid[source] = lfsr[28:22];
      end
    end else begin
      stat_lines = '0;
      stat_rd_mode = '0;
      stat_wr_mode = '0;
      stat_events = '0;
      log_valid = '0;
    end
  end

  // One APB transfer, its access phase held for wait_cycles more clocks
  task automatic apb(input logic write, input logic [11:0] addr, input logic [31:0] data,
                     input logic [3:0] strobe, input integer wait_cycles);
    apb_psel = 1'b1;
    apb_penable = 1'b0;
    apb_pwrite = write;
    apb_paddr = addr;
    apb_pwdata = data;
    apb_pstrb = strobe;
    apb_pprot = 3'b010;
    step();
    apb_penable = 1'b1;
    repeat (wait_cycles + 1) step();
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    step();
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data);
    apb(1'b1, addr, data, 4'hF, 0);
  endtask

  task automatic apb_read(input logic [11:0] addr);
    apb(1'b0, addr, 32'd0, 4'h0, 0);
  endtask

  task automatic read_all();
    for (int addr = 0; addr <= REG_LAST; addr += 4) begin
      apb_read(12'(addr));
    end
  endtask

  task automatic reset_phase();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) step();
    rst_n = 1'b1;
    step();
  endtask

  initial begin
    if (!$value$plusargs("trace=%s", trace_name)) begin
      $display("FAIL: no +trace=<file>");
      $finish;
    end
    trace = $fopen(trace_name, "w");
    cycle = 0;
    unknown_samples = 0;
    tracing = 1'b0;
    events_on = 1'b0;
    lfsr = 32'h1234_5678;
    run = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    apb_pwrite = 1'b0;
    apb_paddr = '0;
    apb_pwdata = '0;
    apb_pstrb = '0;
    apb_pprot = '0;
    keyst_internal_fresh = 1'b0;
    keyst_gcm_any = 1'b0;
    keyst_internal_commit = 1'b0;
    build_done = 1'b0;
    build_failed = 1'b0;
    for (int source = 0; source < 3; source++) begin
      log_class[source] = '0;
      log_line[source] = '0;
      log_keyid[source] = '0;
    end

    // Reset from unknown state, traced from its third clock. A netlist's flops hold X
    // until the first clock edge, and the check below shows that they did.
    rst_n = 1'b0;
    #1;
    started_unknown = ((^{irq, cfg}) === 1'bx);
    repeat (TRACE_FROM) step();
    tracing = 1'b1;
    repeat (RESET_CYCLES - TRACE_FROM) step();
    rst_n = 1'b1;
    step();

    // An access before the engine runs waits in its access phase
    fork
      apb(1'b0, REG_ID, 32'd0, 4'h0, 3);
      begin
        repeat (3) step();
        run = 1'b1;
      end
    join

    // Region set-up and a build
    read_all();
    apb_write(REG_CTRL, 32'h0000_0002);
    apb_write(REG_PROT_SIZE, 32'h0000_0001);
    apb_write(REG_PROT_BASE_LO, 32'h8000_0000);
    apb_write(REG_PROT_BASE_HI, 32'h0000_0012);
    apb_write(REG_META_BASE_LO, 32'hF000_0000);
    apb_write(REG_META_BASE_HI, 32'h0000_0012);
    apb_write(REG_REGION_CTRL, 32'h0000_0003);
    apb_write(REG_META_BASE_LO, 32'h0000_0000);
    apb_write(REG_META_BASE_HI, 32'h0000_0013);
    apb_write(REG_REGION_CTRL, 32'h0000_0003);
    keyst_internal_fresh = 1'b1;
    apb_write(REG_REGION_CTRL, 32'h0000_0003);
    repeat (5) step();
    build_done = 1'b1;
    step();
    build_done = 1'b0;
    apb_read(REG_STATUS);
    apb_write(REG_PROT_SIZE, 32'h0000_0003);
    apb(1'b1, REG_PROT_BASE_HI, 32'h0000_00FF, 4'h2, 0);

    // Log and statistics traffic under register reads
    apb_write(REG_IRQ_ENABLE, 32'h0000_0003);
    events_on = 1'b1;
    repeat (6) begin
      apb_read(REG_LOG_STATUS);
      apb_read(REG_LOG_ADDR_LO);
      apb_read(REG_LOG_INFO);
      apb_write(REG_LOG_POP, 32'h0000_0001);
      apb_read(REG_IRQ_STATUS);
      apb_write(REG_IRQ_STATUS, 32'h0000_0001);
      repeat (4) step();
    end
    read_all();
    events_on = 1'b0;
    repeat (3) step();
    read_all();

    // Drain the log, then clear the statistics
    repeat (18) begin
      apb_read(REG_LOG_INFO);
      apb_write(REG_LOG_POP, 32'h0000_0001);
    end
    apb_write(REG_IRQ_STATUS, 32'h0000_0003);
    apb_write(REG_STAT_CTRL, 32'h0000_0001);
    read_all();

    // Refused writes under GCM mode and after the lock
    keyst_gcm_any = 1'b1;
    apb_write(REG_REGION_CTRL, 32'h0000_0000);
    keyst_gcm_any = 1'b0;
    keyst_internal_commit = 1'b1;
    step();
    keyst_internal_commit = 1'b0;
    apb_write(REG_REGION_CTRL, 32'h0000_0000);
    apb_write(REG_CTRL, 32'h0000_0001);
    apb_write(REG_PROT_SIZE, 32'h0000_0002);
    apb_read(REG_PROT_SIZE);
    apb_read(REG_CTRL);
    apb_read(12'h3FC);
    apb_read(12'h0C2);

    // A second reset in the middle of traffic
    events_on = 1'b1;
    apb_write(REG_IRQ_ENABLE, 32'h0000_0003);
    reset_phase();
    events_on = 1'b0;
    read_all();

    repeat (4) step();
    tracing = 1'b0;
    $fclose(trace);
    $display("cycles %0d unknown_samples %0d started_unknown %0d", cycle, unknown_samples,
             started_unknown);
    if (unknown_samples != 0) begin
      $display("FAIL: outputs unknown in %0d traced cycles", unknown_samples);
    end
    $finish;
  end

endmodule
