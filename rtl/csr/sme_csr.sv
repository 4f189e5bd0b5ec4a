// APB4 registers: region bounds and build, error log, lockdown, interrupt and statistics.
// Once the engine runs, an access completes in its first access cycle. Read data, PSLVERR and
// the build start are worked out from the APB inputs in the cycle before the access and
// registered, so every APB output and the build start leave from flops. A write that is not
// refused takes effect at the end of its access cycle, and the key table re-checks a commit
// that it took while a region write was being decided.
module sme_csr
  import sme_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [11:0] apb_paddr,
    input  logic        apb_psel,
    input  logic        apb_penable,
    input  logic        apb_pwrite,
    // verilator lint_off UNUSEDSIGNAL
    // No field sits in write-data bits 27:8 or byte lanes 2 and 1, and no register
    // is qualified by the protection type.
    input  logic [31:0] apb_pwdata,
    input  logic [ 3:0] apb_pstrb,
    input  logic [ 2:0] apb_pprot,
    // verilator lint_on UNUSEDSIGNAL
    output logic        apb_pready,
    output logic [31:0] apb_prdata,
    output logic        apb_pslverr,

    output logic irq,

    sme_run_if.dst   run,
    sme_cfg_if.src   cfg,
    sme_build_if.csr build,
    sme_keyst_if.csr keyst,
    sme_log_if.dst   log_in,
    sme_log_if.dst   log_trk,
    sme_log_if.dst   log_meta,
    sme_stat_if.csr  stat
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned IRQ_W = 2;
  localparam int unsigned SIZE_SEL_W = 3;
  localparam int unsigned PROT_LSB = SME_REGION_LOG2_MIN;
  localparam int unsigned META_LSB = SME_REGION_LOG2_MIN - 2;
  localparam int unsigned LOW_HALF_MSB = 31;
  localparam int unsigned HIGH_HALF_LSB = 32;
  localparam int unsigned LOG_COUNT_W = 5;
  localparam int unsigned LOG_LOST_W = 16;
  localparam logic [SIZE_SEL_W-1:0] SIZE_SEL_MAX = 3'd4;

  // Offsets
  localparam logic [ADDR_W-1:0] REG_ID = 12'h000;
  localparam logic [ADDR_W-1:0] REG_CTRL = 12'h004;
  localparam logic [ADDR_W-1:0] REG_STATUS = 12'h008;
  localparam logic [ADDR_W-1:0] REG_PROT_BASE_LO = 12'h010;
  localparam logic [ADDR_W-1:0] REG_PROT_BASE_HI = 12'h014;
  localparam logic [ADDR_W-1:0] REG_PROT_SIZE = 12'h018;
  localparam logic [ADDR_W-1:0] REG_META_BASE_LO = 12'h01C;
  localparam logic [ADDR_W-1:0] REG_META_BASE_HI = 12'h020;
  localparam logic [ADDR_W-1:0] REG_REGION_CTRL = 12'h024;
  localparam logic [ADDR_W-1:0] REG_LOG_STATUS = 12'h040;
  localparam logic [ADDR_W-1:0] REG_LOG_ADDR_LO = 12'h044;
  localparam logic [ADDR_W-1:0] REG_LOG_ADDR_HI = 12'h048;
  localparam logic [ADDR_W-1:0] REG_LOG_INFO = 12'h04C;
  localparam logic [ADDR_W-1:0] REG_LOG_POP = 12'h050;
  localparam logic [ADDR_W-1:0] REG_IRQ_STATUS = 12'h060;
  localparam logic [ADDR_W-1:0] REG_IRQ_ENABLE = 12'h064;
  localparam logic [ADDR_W-1:0] REG_STAT_CTRL = 12'h070;

  localparam logic [DATA_W-1:0] SME_ID_VALUE = 32'h534D_4501;

  // Field positions
  localparam int unsigned REGION_ENABLE_BIT = 0;
  localparam int unsigned REGION_BUILD_BIT = 1;
  localparam int unsigned LOG_SOURCES = 3;

  // Register state
  logic                                   cfg_lock;
  logic                                   lockdown_en;
  logic           [SME_ADDR_W-1:PROT_LSB] prot_base;
  logic           [       SIZE_SEL_W-1:0] size_sel;
  logic           [SME_ADDR_W-1:META_LSB] meta_base;
  logic                                   region_enable;
  logic                                   built;
  logic                                   building;
  logic                                   meta_reads;
  logic                                   lockdown;
  logic           [            IRQ_W-1:0] irq_status;
  logic           [            IRQ_W-1:0] irq_enable;

  // Access decode
  logic                                   access;
  logic                                   setup;
  logic           [                 11:0] paddr_q;
  // Held copies of write data and strobes, with the same unused bits as the ports
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [           DATA_W-1:0] pwdata_q;
  logic           [                  3:0] pstrb_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                   pwrite_q;
  logic                                   run_q;
  logic                                   write_done;
  logic                                   mapped;
  logic                                   region_reg;
  logic                                   base_reg;
  logic                                   write_refused;
  logic                                   region_ctrl_write;
  logic                                   enable_write;
  logic                                   build_write;
  logic                                   build_accept;
  logic                                   enable_clear;
  logic                                   access_error;
  logic           [           DATA_W-1:0] read_value;
  logic                                   decide;
  logic                                   completes_next;
  logic                                   build_ok;
  logic           [           DATA_W-1:0] prdata_q;
  logic                                   pslverr_q;
  logic                                   build_start_q;

  // Region check
  logic           [SME_ADDR_W-1:PROT_LSB] prot_below;
  logic           [SME_ADDR_W-1:META_LSB] meta_below;
  logic           [SME_ADDR_W-1:PROT_LSB] meta_in_prot_diff;
  logic                                   region_ok;

  // Error log
  logic                                   log_pop;
  logic                                   log_head_valid;
  sme_log_class_e                         log_head_class;
  sme_line_t                              log_head_line;
  sme_keyid_t                             log_head_keyid;
  logic           [      LOG_COUNT_W-1:0] log_count;
  logic           [       LOG_LOST_W-1:0] log_lost_count;
  logic                                   log_added;
  logic                                   log_lost;
  logic           [       SME_ADDR_W-1:0] log_head_addr;
  sme_keyid_t                             log_info_keyid;
  logic           [                  3:0] log_info_class;
  logic           [            IRQ_W-1:0] irq_set;
  logic           [      LOG_SOURCES-1:0] log_valid;
  sme_log_class_e                         log_class         [LOG_SOURCES];
  logic           [      LOG_SOURCES-1:0] log_locks;
  logic           [            IRQ_W-1:0] irq_clear;

  // Statistics
  logic                                   stat_clear;
  logic                                   stat_mapped;
  logic           [           DATA_W-1:0] stat_value;

  assign apb_pready     = run_q;
  assign access         = apb_psel && apb_penable;
  assign setup          = apb_psel && !apb_penable;

  // The answer is worked out in every cycle before the one that completes, from the APB
  // inputs, which hold from setup to the end of the access
  assign decide         = setup || (access && !run_q);
  assign completes_next = decide && run.run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else begin
      run_q <= run.run;
    end
  end

  // Transfer fields, held from the setup cycle through the access cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      paddr_q  <= '0;
      pwdata_q <= '0;
      pstrb_q  <= '0;
      pwrite_q <= 1'b0;
    end else if (setup) begin
      paddr_q  <= apb_paddr;
      pwdata_q <= apb_pwdata;
      pstrb_q  <= apb_pstrb;
      pwrite_q <= apb_pwrite;
    end
  end

  // Region check. Base bits below the size must be zero. Because the carve-out is aligned and
  // smaller than the region, it overlaps the region exactly when it starts inside it.
  always_comb begin
    for (int unsigned bit_index = PROT_LSB; bit_index < SME_ADDR_W; bit_index++) begin
      prot_below[bit_index] = (bit_index < sme_region_log2(size_sel));
    end
    for (int unsigned bit_index = META_LSB; bit_index < SME_ADDR_W; bit_index++) begin
      meta_below[bit_index] = (bit_index + 2 < sme_region_log2(size_sel));
    end
  end

  assign meta_in_prot_diff = (meta_base[SME_ADDR_W-1:PROT_LSB] ^ prot_base) & ~prot_below;
  assign region_ok = (size_sel <= SIZE_SEL_MAX) && ((prot_base & prot_below) == '0)
      && ((meta_base & meta_below) == '0) && (meta_in_prot_diff != '0);

  // Offset decode
  always_comb begin
    mapped = 1'b1;
    read_value = '0;
    case (apb_paddr)
      REG_ID: read_value = SME_ID_VALUE;
      REG_CTRL: read_value = {30'd0, lockdown_en, cfg_lock};
      REG_STATUS: read_value = {27'd0, building, lockdown, built, region_enable, run.run};
      REG_PROT_BASE_LO: read_value = {prot_base[LOW_HALF_MSB:PROT_LSB], 30'd0};
      REG_PROT_BASE_HI: read_value = {24'd0, prot_base[SME_ADDR_W-1:HIGH_HALF_LSB]};
      REG_PROT_SIZE: read_value = {29'd0, size_sel};
      REG_META_BASE_LO: read_value = {meta_base[LOW_HALF_MSB:META_LSB], 28'd0};
      REG_META_BASE_HI: read_value = {24'd0, meta_base[SME_ADDR_W-1:HIGH_HALF_LSB]};
      REG_REGION_CTRL: read_value = {31'd0, region_enable};
      REG_LOG_STATUS: read_value = {log_lost_count, 11'd0, log_count};
      REG_LOG_ADDR_LO: read_value = log_head_addr[LOW_HALF_MSB:0];
      REG_LOG_ADDR_HI: read_value = {24'd0, log_head_addr[SME_ADDR_W-1:HIGH_HALF_LSB]};
      REG_LOG_INFO: read_value = {log_head_valid, 16'd0, log_info_keyid, 4'd0, log_info_class};
      REG_LOG_POP: read_value = '0;
      REG_IRQ_STATUS: read_value = {30'd0, irq_status};
      REG_IRQ_ENABLE: read_value = {30'd0, irq_enable};
      REG_STAT_CTRL: read_value = '0;
      default: begin
        mapped = stat_mapped;
        read_value = stat_value;
      end
    endcase
  end

  assign region_reg = (apb_paddr >= REG_PROT_BASE_LO) && (apb_paddr <= REG_REGION_CTRL);
  assign base_reg = (apb_paddr >= REG_PROT_BASE_LO) && (apb_paddr <= REG_META_BASE_HI);

  // Region control write, with byte 0 enabled
  assign region_ctrl_write = (apb_paddr == REG_REGION_CTRL);
  assign enable_write = region_ctrl_write && apb_pstrb[0] && apb_pwdata[REGION_ENABLE_BIT];
  assign build_write = region_ctrl_write && apb_pstrb[0] && apb_pwdata[REGION_BUILD_BIT];

  // Refused writes. A size above 4 is stored and only refused when ENABLE is set. While a
  // build runs or a key ID is in GCM mode, the region must not move, so every write to
  // SME_REGION_CTRL is refused. A build also needs ENABLE after the write and a fresh
  // internal key.
  always_comb begin
    write_refused = 1'b0;
    if (region_reg && cfg_lock) begin
      write_refused = 1'b1;
    end
    if (base_reg && region_enable) begin
      write_refused = 1'b1;
    end
    if (region_ctrl_write && (building || keyst.gcm_any)) begin
      write_refused = 1'b1;
    end
    if (enable_write && !region_ok) begin
      write_refused = 1'b1;
    end
    if (build_write && !(apb_pwdata[REGION_ENABLE_BIT] && keyst.internal_fresh)) begin
      write_refused = 1'b1;
    end
  end

  assign access_error = !mapped || (apb_pwrite && write_refused);
  assign build_ok = apb_pwrite && build_write && !access_error;

  // Read data is zero for a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q      <= '0;
      pslverr_q     <= 1'b0;
      build_start_q <= 1'b0;
    end else begin
      if (decide) begin
        prdata_q  <= apb_pwrite ? '0 : read_value;
        pslverr_q <= access_error;
      end
      build_start_q <= completes_next && build_ok;
    end
  end

  assign apb_prdata = prdata_q;
  assign apb_pslverr = pslverr_q;

  assign write_done = access && run_q && pwrite_q && !pslverr_q;
  assign build_accept = build_start_q;
  assign enable_clear = write_done && (paddr_q == REG_REGION_CTRL) && pstrb_q[0]
      && !pwdata_q[REGION_ENABLE_BIT];

  // Control and region registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_lock      <= 1'b0;
      lockdown_en   <= 1'b0;
      prot_base     <= '0;
      size_sel      <= '0;
      meta_base     <= '0;
      region_enable <= 1'b0;
      irq_enable    <= '0;
    end else if (write_done) begin
      case (paddr_q)
        REG_CTRL: begin
          if (pstrb_q[0]) begin
            cfg_lock <= cfg_lock || pwdata_q[0];
            if (!cfg_lock) begin
              lockdown_en <= pwdata_q[1];
            end
          end
        end
        REG_PROT_BASE_LO: begin
          if (pstrb_q[3]) begin
            prot_base[LOW_HALF_MSB:PROT_LSB] <= pwdata_q[LOW_HALF_MSB:PROT_LSB];
          end
        end
        REG_PROT_BASE_HI: begin
          if (pstrb_q[0]) begin
            prot_base[SME_ADDR_W-1:HIGH_HALF_LSB] <= pwdata_q[7:0];
          end
        end
        REG_PROT_SIZE: begin
          if (pstrb_q[0]) begin
            size_sel <= pwdata_q[SIZE_SEL_W-1:0];
          end
        end
        REG_META_BASE_LO: begin
          if (pstrb_q[3]) begin
            meta_base[LOW_HALF_MSB:META_LSB] <= pwdata_q[LOW_HALF_MSB:META_LSB];
          end
        end
        REG_META_BASE_HI: begin
          if (pstrb_q[0]) begin
            meta_base[SME_ADDR_W-1:HIGH_HALF_LSB] <= pwdata_q[7:0];
          end
        end
        REG_REGION_CTRL: begin
          if (pstrb_q[0]) begin
            region_enable <= pwdata_q[REGION_ENABLE_BIT];
          end
        end
        REG_IRQ_ENABLE: begin
          if (pstrb_q[0]) begin
            irq_enable <= pwdata_q[IRQ_W-1:0];
          end
        end
        default: ;
      endcase
    end
  end

  // Error log
  assign log_pop = write_done && (paddr_q == REG_LOG_POP) && pstrb_q[0] && pwdata_q[0];

  sme_csr_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .log_in    (log_in),
      .log_trk   (log_trk),
      .log_meta  (log_meta),
      .pop       (log_pop),
      .head_valid(log_head_valid),
      .head_class(log_head_class),
      .head_line (log_head_line),
      .head_keyid(log_head_keyid),
      .count     (log_count),
      .lost_count(log_lost_count),
      .added     (log_added),
      .lost      (log_lost)
  );

  // Statistics
  assign stat_clear = write_done && (paddr_q == REG_STAT_CTRL) && pstrb_q[0] && pwdata_q[0];

  sme_csr_stat u_stat (
      .clk        (clk),
      .rst_n      (rst_n),
      .stat       (stat),
      .log_in     (log_in),
      .log_trk    (log_trk),
      .log_meta   (log_meta),
      .clear      (stat_clear),
      .read_addr  (apb_paddr),
      .read_mapped(stat_mapped),
      .read_value (stat_value)
  );

  // Head fields read as zero while the log is empty
  assign log_head_addr = log_head_valid ? {log_head_line, SME_LINE_OFS_W'(0)} : '0;
  assign log_info_keyid = log_head_valid ? log_head_keyid : '0;
  assign log_info_class = log_head_valid ? log_head_class : SME_LOG_NONE;

  // Interrupt. A new event wins over a clear in the same cycle.
  assign irq_set = {log_lost, log_added};
  assign irq_clear = (write_done && (paddr_q == REG_IRQ_STATUS) && pstrb_q[0])
      ? pwdata_q[IRQ_W-1:0] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq <= 1'b0;
    end else begin
      irq_status <= (irq_status & ~irq_clear) | irq_set;
      irq <= |(irq_status & irq_enable);
    end
  end

  // Region build. BUILT falls when a build starts, when ENABLE is cleared and when a new
  // internal key takes effect, and rises with the build's done pulse unless a line write of
  // the build failed.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      built    <= 1'b0;
      building <= 1'b0;
    end else begin
      if (build_accept) begin
        building <= 1'b1;
      end else if (build.done) begin
        building <= 1'b0;
      end

      if (build_accept || enable_clear || keyst.internal_commit) begin
        built <= 1'b0;
      end else if (build.done && !build.failed) begin
        built <= 1'b1;
      end
    end
  end

  assign build.start       = build_accept;
  assign keyst.build_start = build_accept;

  // Lockdown. An entry that finds the log full still locks down, so the sources are
  // watched here and not at the queue.
  assign log_valid         = {log_meta.valid, log_trk.valid, log_in.valid};
  assign log_class         = '{log_in.log_class, log_trk.log_class, log_meta.log_class};

  always_comb begin
    for (int unsigned source = 0; source < LOG_SOURCES; source++) begin
      log_locks[source] = log_valid[source] && ((log_class[source] == SME_LOG_EVICT_FAIL)
          || (lockdown_en && (log_class[source] inside {SME_LOG_DATA_TAG, SME_LOG_CTR_TAG,
          SME_LOG_NODE_TAG})));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lockdown <= 1'b0;
    end else if (log_locks != '0) begin
      lockdown <= 1'b1;
    end
  end

  // The metadata read share in sme_axi_out follows this flag a clock late. A data read
  // granted in that clock is like one granted before the rise, and finishes normally.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      meta_reads <= 1'b0;
    end else begin
      meta_reads <= keyst.gcm_any || building;
    end
  end

  // Region configuration
  assign cfg.cfg.valid         = region_enable;
  assign cfg.cfg.prot_base     = prot_base;
  assign cfg.cfg.prot_size_sel = size_sel;
  assign cfg.cfg.meta_base     = meta_base;
  assign cfg.cfg.built         = built;
  assign cfg.cfg.building      = building;
  assign cfg.cfg.lockdown      = lockdown;
  assign cfg.cfg.meta_reads    = meta_reads;

endmodule
