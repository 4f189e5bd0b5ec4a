// Statistics counters. The events of a clock are first registered as a small step per
// counter, and the steps are added to the 32-bit counters one clock later, so the event
// logic, the adders and the APB read mux each sit on a path of their own. A clear zeroes
// the counters and the registered steps together, so an event in the clock of the clear is
// not counted.
module sme_csr_stat
  import sme_pkg::*;
#(
    localparam int unsigned ADDR_W  = 12,
    localparam int unsigned COUNT_W = 32
) (
    input logic clk,
    input logic rst_n,

    sme_stat_if.csr stat,
    sme_log_if.dst  log_in,
    sme_log_if.dst  log_trk,
    sme_log_if.dst  log_meta,

    input  logic               clear,
    input  logic [ ADDR_W-1:0] read_addr,
    output logic               read_mapped,
    output logic [COUNT_W-1:0] read_value
);

  localparam int unsigned EVENTS = 16;
  localparam int unsigned CLASSES = 12;
  localparam int unsigned SOURCES = 3;
  localparam int unsigned STEP_W = 2;
  localparam int unsigned SLOT_W = 4;

  // Event counters from 0x080 and class counters from 0x0C0, one 64-byte block each
  localparam logic [ADDR_W-7:0] EVENT_BLOCK = 6'h02;
  localparam logic [ADDR_W-7:0] CLASS_BLOCK = 6'h03;

  // Event counters in offset order
  typedef enum logic [SLOT_W-1:0] {
    STAT_RD_BYPASS = 4'd0,
    STAT_WR_BYPASS = 4'd1,
    STAT_RD_XTS    = 4'd2,
    STAT_WR_XTS    = 4'd3,
    STAT_RD_GCM    = 4'd4,
    STAT_WR_GCM    = 4'd5,
    STAT_META_HIT  = 4'd6,
    STAT_META_MISS = 4'd7,
    STAT_WALKS     = 4'd8,
    STAT_EVICTIONS = 4'd9,
    STAT_REKEYS    = 4'd10,
    STAT_POISON    = 4'd11,
    STAT_SLVERR    = 4'd12,
    STAT_PF_ISSUED = 4'd13,
    STAT_PF_DROP   = 4'd14,
    STAT_PF_USED   = 4'd15
  } stat_e;

  logic           [ STEP_W-1:0] event_step  [ EVENTS];
  logic           [ STEP_W-1:0] event_step_q[ EVENTS];
  logic           [COUNT_W-1:0] event_count [ EVENTS];
  logic           [ STEP_W-1:0] class_step  [CLASSES];
  logic           [ STEP_W-1:0] class_step_q[CLASSES];
  logic           [COUNT_W-1:0] class_count [CLASSES];

  logic           [SOURCES-1:0] log_valid;
  sme_log_class_e               log_class   [SOURCES];
  logic           [ SLOT_W-1:0] read_slot;

  // Event steps
  always_comb begin
    event_step[STAT_RD_BYPASS] = STEP_W'(stat.rd_line && (stat.rd_mode == SME_MODE_BYPASS));
    event_step[STAT_WR_BYPASS] = STEP_W'(stat.wr_line && (stat.wr_mode == SME_MODE_BYPASS));
    event_step[STAT_RD_XTS]    = STEP_W'(stat.rd_line && (stat.rd_mode == SME_MODE_XTS));
    event_step[STAT_WR_XTS]    = STEP_W'(stat.wr_line && (stat.wr_mode == SME_MODE_XTS));
    event_step[STAT_RD_GCM]    = STEP_W'(stat.rd_line && (stat.rd_mode == SME_MODE_GCM));
    event_step[STAT_WR_GCM]    = STEP_W'(stat.wr_line && (stat.wr_mode == SME_MODE_GCM));
    event_step[STAT_META_HIT]  = STEP_W'(stat.ctr_hit) + STEP_W'(stat.mac_hit);
    event_step[STAT_META_MISS] = STEP_W'(stat.ctr_miss) + STEP_W'(stat.mac_miss);
    event_step[STAT_WALKS]     = STEP_W'(stat.walk_start);
    event_step[STAT_EVICTIONS] = STEP_W'(stat.writeback);
    event_step[STAT_REKEYS]    = STEP_W'(stat.rekey_done);
    event_step[STAT_POISON]    = STEP_W'(stat.r_poison);
    event_step[STAT_SLVERR]    = STEP_W'(stat.r_slverr) + STEP_W'(stat.b_slverr);
    event_step[STAT_PF_ISSUED] = STEP_W'(stat.pf_issued);
    event_step[STAT_PF_DROP]   = STEP_W'(stat.pf_dropped);
    event_step[STAT_PF_USED]   = STEP_W'(stat.pf_used);
  end

  // Class steps, from the log sources ahead of the queue so that lost entries count too
  assign log_valid = {log_meta.valid, log_trk.valid, log_in.valid};
  assign log_class = '{log_in.log_class, log_trk.log_class, log_meta.log_class};

  always_comb begin
    for (int unsigned index = 0; index < CLASSES; index++) begin
      class_step[index] = '0;
      for (int unsigned source = 0; source < SOURCES; source++) begin
        class_step[index] = class_step[index] + STEP_W'(log_valid[source]
            && (log_class[source] == sme_log_class_e'(index + 1)));
      end
    end
  end

  // Steps, then counters
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int unsigned index = 0; index < EVENTS; index++) begin
        event_step_q[index] <= '0;
        event_count[index]  <= '0;
      end
      for (int unsigned index = 0; index < CLASSES; index++) begin
        class_step_q[index] <= '0;
        class_count[index]  <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < EVENTS; index++) begin
        event_step_q[index] <= event_step[index];
        event_count[index]  <= event_count[index] + COUNT_W'(event_step_q[index]);
      end
      for (int unsigned index = 0; index < CLASSES; index++) begin
        class_step_q[index] <= class_step[index];
        class_count[index]  <= class_count[index] + COUNT_W'(class_step_q[index]);
      end
    end
  end

  // Read select. Class n sits at 0x0C0 + 4n, so slot 0 of the class block is unmapped.
  assign read_slot = read_addr[SLOT_W+1:2];

  always_comb begin
    read_mapped = 1'b0;
    read_value  = '0;
    if (read_addr[1:0] == '0) begin
      if ((read_addr[ADDR_W-1:6] == EVENT_BLOCK) && ({1'b0, read_slot} < (SLOT_W + 1)'(EVENTS))) begin
        read_mapped = 1'b1;
        read_value  = event_count[read_slot];
      end else if ((read_addr[ADDR_W-1:6] == CLASS_BLOCK) && (read_slot != '0)
          && (read_slot <= SLOT_W'(CLASSES))) begin
        read_mapped = 1'b1;
        read_value  = class_count[read_slot-1'b1];
      end
    end
  end

endmodule
