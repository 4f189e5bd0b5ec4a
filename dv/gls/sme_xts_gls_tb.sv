// Seeded tweak, read and write traffic for sme_xts, checked against OpenSSL cases and traced once per clock
`timescale 1ns / 1ps

module sme_xts_gls_tb;

  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned DRIVE_DELAY = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned TRACE_FROM = 2;
  localparam int unsigned RANDOM_CYCLES = 1200;
  localparam int unsigned FULL_RATE_CYCLES = 200;
  localparam int unsigned DATA_W = 512;
  localparam int unsigned BLOCK_W = 128;
  localparam int unsigned LINE_W = 34;
  localparam int unsigned LINE_OFS_W = 6;
  localparam int unsigned KEYID_W = 7;
  localparam int unsigned ENTRY_W = 7;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned KEY_SEL_W = 2;
  localparam int unsigned LANE_LAT = 16;
  localparam int unsigned LANES = 3;
  localparam int unsigned ROWS = 128;
  localparam int unsigned RECORD_W = 8 + 40 + 3 * DATA_W;
  localparam int unsigned REPORT_MAX = 10;
  localparam logic [31:0] LFSR_TAPS = 32'h04C1_1DB7;

  // Lane numbers and key selects
  localparam int unsigned TWEAK = 0;
  localparam int unsigned READ = 1;
  localparam int unsigned WRITE = 2;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_ENC = 2'd0;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_DEC = 2'd1;
  localparam logic [KEY_SEL_W-1:0] KEY_SEL_TWEAK = 2'd2;

  logic                                 clk = 1'b0;
  logic                                 rst_n;

  // Tracker side
  logic                                 tw_valid;
  logic                                 tw_ready;
  logic   [ ENTRY_W-1:0]                tw_entry;
  logic   [ KEYID_W-1:0]                tw_keyid;
  logic   [  LINE_W-1:0]                tw_line;
  logic                                 tw_rsp_valid;
  logic   [ ENTRY_W-1:0]                tw_rsp_entry;
  logic   [  DATA_W-1:0]                tw_rsp_tweaks;

  logic                                 rd_valid;
  logic                                 rd_ready;
  logic   [ ENTRY_W-1:0]                rd_entry;
  logic   [ KEYID_W-1:0]                rd_keyid;
  logic   [  DATA_W-1:0]                rd_data;
  logic   [  DATA_W-1:0]                rd_tweaks;
  logic                                 rd_rsp_valid;
  logic   [ ENTRY_W-1:0]                rd_rsp_entry;
  logic   [  DATA_W-1:0]                rd_rsp_data;
  logic                                 rd_grant;
  logic                                 tw_grant;

  logic                                 wr_valid;
  logic                                 wr_ready;
  logic   [ ENTRY_W-1:0]                wr_entry;
  logic   [ KEYID_W-1:0]                wr_keyid;
  logic   [  DATA_W-1:0]                wr_data;
  logic   [  DATA_W-1:0]                wr_tweaks;
  logic                                 wr_rsp_valid;
  logic   [ ENTRY_W-1:0]                wr_rsp_entry;
  logic   [  DATA_W-1:0]                wr_rsp_data;

  // Lane side, indexed by lane number
  logic   [   LANES-1:0]                lane_req_valid;
  logic   [   LANES-1:0]                lane_req_ready;
  logic   [   LANES-1:0][  KEYID_W-1:0] lane_req_keyid;
  logic   [   LANES-1:0]                lane_req_internal;
  logic   [   LANES-1:0][KEY_SEL_W-1:0] lane_req_key_sel;
  logic   [   LANES-1:0][   DATA_W-1:0] lane_req_data;
  logic   [   LANES-1:0][    TAG_W-1:0] lane_req_tag;
  logic   [   LANES-1:0]                lane_rsp_valid;
  logic   [   LANES-1:0][   DATA_W-1:0] lane_rsp_data;
  logic   [   LANES-1:0][    TAG_W-1:0] lane_rsp_tag;

  // Lane pipelines, stage 0 holding the grant of the cycle before
  logic                                 pipe_valid        [LANES] [LANE_LAT];
  logic   [   TAG_W-1:0]                pipe_tag          [LANES] [LANE_LAT];
  logic   [  DATA_W-1:0]                pipe_data         [LANES] [LANE_LAT];

  // OpenSSL cases and the next row of each port
  logic   [RECORD_W-1:0]                cases             [ ROWS];
  integer                               next_row          [LANES];
  logic                                 busy;

  logic                                 tracing;
  logic   [        31:0]                lfsr;
  integer                               seed;
  integer                               trace;
  integer                               cycle;
  integer                               unknown_samples;
  integer                               errors;
  integer                               checked           [LANES];
  logic                                 started_unknown;
  string                                trace_name;
  string                                cases_name;

  always #HALF_PERIOD clk = ~clk;

  // Design under test
`ifdef SME_GLS
  logic [BLOCK_W-1:0] tw_req_data;

  assign lane_req_data[TWEAK] = DATA_W'(tw_req_data);

  sme_xts u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .\trk.tw_valid        (tw_valid),
      .\trk.tw_ready        (tw_ready),
      .\trk.tw_entry        (tw_entry),
      .\trk.tw_keyid        (tw_keyid),
      .\trk.tw_line         (tw_line),
      .\trk.tw_rsp_valid    (tw_rsp_valid),
      .\trk.tw_rsp_entry    (tw_rsp_entry),
      .\trk.tw_rsp_tweaks   (tw_rsp_tweaks),
      .\trk.rd_valid        (rd_valid),
      .\trk.rd_ready        (rd_ready),
      .\trk.rd_entry        (rd_entry),
      .\trk.rd_keyid        (rd_keyid),
      .\trk.rd_data         (rd_data),
      .\trk.rd_tweaks       (rd_tweaks),
      .\trk.rd_rsp_valid    (rd_rsp_valid),
      .\trk.rd_rsp_entry    (rd_rsp_entry),
      .\trk.rd_rsp_data     (rd_rsp_data),
      .\trk.rd_grant        (rd_grant),
      .\trk.tw_grant        (tw_grant),
      .\trk.wr_valid        (wr_valid),
      .\trk.wr_ready        (wr_ready),
      .\trk.wr_entry        (wr_entry),
      .\trk.wr_keyid        (wr_keyid),
      .\trk.wr_data         (wr_data),
      .\trk.wr_tweaks       (wr_tweaks),
      .\trk.wr_rsp_valid    (wr_rsp_valid),
      .\trk.wr_rsp_entry    (wr_rsp_entry),
      .\trk.wr_rsp_data     (wr_rsp_data),
      .\aes_rd.req_valid    (lane_req_valid[READ]),
      .\aes_rd.req_ready    (lane_req_ready[READ]),
      .\aes_rd.req_keyid    (lane_req_keyid[READ]),
      .\aes_rd.req_internal (lane_req_internal[READ]),
      .\aes_rd.req_key_sel  (lane_req_key_sel[READ]),
      .\aes_rd.req_data     (lane_req_data[READ]),
      .\aes_rd.req_tag      (lane_req_tag[READ]),
      .\aes_rd.rsp_valid    (lane_rsp_valid[READ]),
      .\aes_rd.rsp_data     (lane_rsp_data[READ]),
      .\aes_rd.rsp_tag      (lane_rsp_tag[READ]),
      .\aes_wr.req_valid    (lane_req_valid[WRITE]),
      .\aes_wr.req_ready    (lane_req_ready[WRITE]),
      .\aes_wr.req_keyid    (lane_req_keyid[WRITE]),
      .\aes_wr.req_internal (lane_req_internal[WRITE]),
      .\aes_wr.req_key_sel  (lane_req_key_sel[WRITE]),
      .\aes_wr.req_data     (lane_req_data[WRITE]),
      .\aes_wr.req_tag      (lane_req_tag[WRITE]),
      .\aes_wr.rsp_valid    (lane_rsp_valid[WRITE]),
      .\aes_wr.rsp_data     (lane_rsp_data[WRITE]),
      .\aes_wr.rsp_tag      (lane_rsp_tag[WRITE]),
      .\aes_tw.req_valid    (lane_req_valid[TWEAK]),
      .\aes_tw.req_ready    (lane_req_ready[TWEAK]),
      .\aes_tw.req_keyid    (lane_req_keyid[TWEAK]),
      .\aes_tw.req_internal (lane_req_internal[TWEAK]),
      .\aes_tw.req_key_sel  (lane_req_key_sel[TWEAK]),
      .\aes_tw.req_data     (tw_req_data),
      .\aes_tw.req_tag      (lane_req_tag[TWEAK]),
      .\aes_tw.rsp_valid    (lane_rsp_valid[TWEAK]),
      .\aes_tw.rsp_data     (lane_rsp_data[TWEAK][BLOCK_W-1:0]),
      .\aes_tw.rsp_tag      (lane_rsp_tag[TWEAK])
  );
`else
  sme_xts_if xts_bus ();
  sme_aes_if #(.BLOCKS(DATA_W / BLOCK_W)) aes_rd_bus ();
  sme_aes_if #(.BLOCKS(DATA_W / BLOCK_W)) aes_wr_bus ();
  sme_aes_if #(.BLOCKS(1)) aes_tw_bus ();

  assign xts_bus.tw_valid = tw_valid;
  assign xts_bus.tw_entry = tw_entry;
  assign xts_bus.tw_keyid = tw_keyid;
  assign xts_bus.tw_line = tw_line;
  assign tw_ready = xts_bus.tw_ready;
  assign tw_rsp_valid = xts_bus.tw_rsp_valid;
  assign tw_rsp_entry = xts_bus.tw_rsp_entry;
  assign tw_rsp_tweaks = xts_bus.tw_rsp_tweaks;
  assign xts_bus.rd_valid = rd_valid;
  assign xts_bus.rd_entry = rd_entry;
  assign xts_bus.rd_keyid = rd_keyid;
  assign xts_bus.rd_data = rd_data;
  assign xts_bus.rd_tweaks = rd_tweaks;
  assign rd_ready = xts_bus.rd_ready;
  assign rd_rsp_valid = xts_bus.rd_rsp_valid;
  assign rd_rsp_entry = xts_bus.rd_rsp_entry;
  assign rd_rsp_data = xts_bus.rd_rsp_data;
  assign rd_grant = xts_bus.rd_grant;
  assign tw_grant = xts_bus.tw_grant;
  assign xts_bus.wr_valid = wr_valid;
  assign xts_bus.wr_entry = wr_entry;
  assign xts_bus.wr_keyid = wr_keyid;
  assign xts_bus.wr_data = wr_data;
  assign xts_bus.wr_tweaks = wr_tweaks;
  assign wr_ready = xts_bus.wr_ready;
  assign wr_rsp_valid = xts_bus.wr_rsp_valid;
  assign wr_rsp_entry = xts_bus.wr_rsp_entry;
  assign wr_rsp_data = xts_bus.wr_rsp_data;

  assign lane_req_valid[READ] = aes_rd_bus.req_valid;
  assign lane_req_keyid[READ] = aes_rd_bus.req_keyid;
  assign lane_req_internal[READ] = aes_rd_bus.req_internal;
  assign lane_req_key_sel[READ] = aes_rd_bus.req_key_sel;
  assign lane_req_data[READ] = aes_rd_bus.req_data;
  assign lane_req_tag[READ] = aes_rd_bus.req_tag;
  assign aes_rd_bus.req_ready = lane_req_ready[READ];
  assign aes_rd_bus.rsp_valid = lane_rsp_valid[READ];
  assign aes_rd_bus.rsp_data = lane_rsp_data[READ];
  assign aes_rd_bus.rsp_tag = lane_rsp_tag[READ];

  assign lane_req_valid[WRITE] = aes_wr_bus.req_valid;
  assign lane_req_keyid[WRITE] = aes_wr_bus.req_keyid;
  assign lane_req_internal[WRITE] = aes_wr_bus.req_internal;
  assign lane_req_key_sel[WRITE] = aes_wr_bus.req_key_sel;
  assign lane_req_data[WRITE] = aes_wr_bus.req_data;
  assign lane_req_tag[WRITE] = aes_wr_bus.req_tag;
  assign aes_wr_bus.req_ready = lane_req_ready[WRITE];
  assign aes_wr_bus.rsp_valid = lane_rsp_valid[WRITE];
  assign aes_wr_bus.rsp_data = lane_rsp_data[WRITE];
  assign aes_wr_bus.rsp_tag = lane_rsp_tag[WRITE];

  assign lane_req_valid[TWEAK] = aes_tw_bus.req_valid;
  assign lane_req_keyid[TWEAK] = aes_tw_bus.req_keyid;
  assign lane_req_internal[TWEAK] = aes_tw_bus.req_internal;
  assign lane_req_key_sel[TWEAK] = aes_tw_bus.req_key_sel;
  assign lane_req_data[TWEAK] = DATA_W'(aes_tw_bus.req_data);
  assign lane_req_tag[TWEAK] = aes_tw_bus.req_tag;
  assign aes_tw_bus.req_ready = lane_req_ready[TWEAK];
  assign aes_tw_bus.rsp_valid = lane_rsp_valid[TWEAK];
  assign aes_tw_bus.rsp_data = lane_rsp_data[TWEAK][BLOCK_W-1:0];
  assign aes_tw_bus.rsp_tag = lane_rsp_tag[TWEAK];

  sme_xts u_dut (
      .clk   (clk),
      .rst_n (rst_n),
      .trk   (xts_bus),
      .aes_rd(aes_rd_bus),
      .aes_wr(aes_wr_bus),
      .aes_tw(aes_tw_bus)
  );
`endif

  // Case fields
  function automatic logic [KEYID_W-1:0] case_keyid(input integer row);
    return cases[row][RECORD_W-1-:8];
  endfunction

  function automatic logic [LINE_W-1:0] case_line(input integer row);
    return cases[row][3*DATA_W+:LINE_W];
  endfunction

  function automatic logic [DATA_W-1:0] case_tweaks(input integer row);
    return cases[row][2*DATA_W+:DATA_W];
  endfunction

  function automatic logic [DATA_W-1:0] case_plain(input integer row);
    return cases[row][DATA_W+:DATA_W];
  endfunction

  function automatic logic [DATA_W-1:0] case_cipher(input integer row);
    return cases[row][0+:DATA_W];
  endfunction

  // What each lane must receive for a row, and what AES returns for it
  function automatic logic [KEY_SEL_W-1:0] lane_key_sel(input integer lane);
    case (lane)
      TWEAK:   return KEY_SEL_TWEAK;
      READ:    return KEY_SEL_DEC;
      default: return KEY_SEL_ENC;
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] lane_input(input integer lane, input integer row);
    case (lane)
      TWEAK:   return DATA_W'({case_line(row), LINE_OFS_W'(0)});
      READ:    return case_cipher(row) ^ case_tweaks(row);
      default: return case_plain(row) ^ case_tweaks(row);
    endcase
  endfunction

  function automatic logic [DATA_W-1:0] lane_output(input integer lane, input integer row);
    logic [DATA_W-1:0] tweaks;
    tweaks = case_tweaks(row);
    case (lane)
      TWEAK:   return DATA_W'(tweaks[BLOCK_W-1:0]);
      READ:    return case_plain(row) ^ case_tweaks(row);
      default: return case_cipher(row) ^ case_tweaks(row);
    endcase
  endfunction

  // What the tracker must get back for a row
  function automatic logic [DATA_W-1:0] expected_response(input integer lane, input integer row);
    case (lane)
      TWEAK:   return case_tweaks(row);
      READ:    return case_plain(row);
      default: return case_cipher(row);
    endcase
  endfunction

  task automatic report(input string what);
    errors = errors + 1;
    if (errors <= REPORT_MAX) begin
      $display("error at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic check_response(input integer lane, input logic valid,
                                input logic [ENTRY_W-1:0] entry, input logic [DATA_W-1:0] data);
    if (valid === 1'b1) begin
      checked[lane] = checked[lane] + 1;
      if ((^entry) === 1'bx) begin
        report($sformatf("lane %0d response entry unknown", lane));
      end else if (data !== expected_response(lane, entry)) begin
        report($sformatf(
               "lane %0d entry %0d response %h, OpenSSL gives %h",
               lane,
               entry,
               data,
               expected_response(
                   lane, entry
               )
               ));
      end
    end
  endtask

  // Output trace, sampled mid-cycle while the inputs are steady. The read and write
  // results go in only under their valid, because the delay lines hold unknown rows in the
  // netlist until a grant writes them.
  function automatic logic [DATA_W-1:0] under(input logic valid, input logic [DATA_W-1:0] value);
    return valid ? value : '0;
  endfunction

  always @(negedge clk) begin
    if (tracing) begin
      $fwrite(trace, "%0d %b%b%b %b%b%b%b%b %h %h %h %h %h %h", cycle, tw_ready, rd_ready,
              wr_ready, tw_rsp_valid, rd_rsp_valid, rd_grant, tw_grant, wr_rsp_valid, tw_rsp_entry,
              tw_rsp_tweaks, rd_rsp_entry, under(rd_rsp_valid, rd_rsp_data), wr_rsp_entry, under(
              wr_rsp_valid, wr_rsp_data));
      for (int lane = 0; lane < LANES; lane++) begin
        $fwrite(trace, " %b%b%h %h %h %h", lane_req_valid[lane], lane_req_internal[lane],
                lane_req_key_sel[lane], lane_req_keyid[lane], lane_req_tag[lane],
                lane_req_data[lane]);
      end
      $fwrite(trace, "\n");
      if ((^{
            tw_ready,
            rd_ready,
            wr_ready,
            tw_rsp_valid,
            rd_rsp_valid,
            wr_rsp_valid,
            tw_rsp_entry,
            tw_rsp_tweaks,
            rd_rsp_entry,
            under(
              rd_rsp_valid, rd_rsp_data
          ), wr_rsp_entry, under(
              wr_rsp_valid, wr_rsp_data
          ), lane_req_valid, lane_req_internal, lane_req_key_sel, lane_req_keyid, lane_req_tag,
              lane_req_data}) === 1'bx) begin
        unknown_samples = unknown_samples + 1;
      end
      check_response(TWEAK, tw_rsp_valid, tw_rsp_entry, tw_rsp_tweaks);
      check_response(READ, rd_rsp_valid, rd_rsp_entry, rd_rsp_data);
      check_response(WRITE, wr_rsp_valid, wr_rsp_entry, wr_rsp_data);
      cycle = cycle + 1;
    end
  end

  function automatic logic [31:0] lfsr_next(input logic [31:0] value);
    return {value[30:0], 1'b0} ^ (value[31] ? LFSR_TAPS : 32'd0);
  endfunction

  task automatic random_word(output logic [31:0] word);
    lfsr = lfsr_next(lfsr);
    word = lfsr;
  endtask

  task automatic random_line(output logic [DATA_W-1:0] line);
    logic [31:0] word;
    for (int part = 0; part < DATA_W / 32; part++) begin
      random_word(word);
      line[part*32+:32] = word;
    end
  endtask

  // Lane models. A grant checks the request against its row and enters stage 0 with the
  // AES result of the row. A request that differs from its row comes back with the
  // difference folded into the result, so that the tracker check sees it as well.
  task automatic lanes_step();
    logic [DATA_W-1:0] expected;
    logic [TAG_W-1:0] tag;
    integer row;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = LANE_LAT - 1; stage > 0; stage--) begin
        pipe_valid[lane][stage] = pipe_valid[lane][stage-1];
        pipe_tag[lane][stage]   = pipe_tag[lane][stage-1];
        pipe_data[lane][stage]  = pipe_data[lane][stage-1];
      end
      pipe_valid[lane][0] = rst_n && lane_req_valid[lane] && lane_req_ready[lane];
      pipe_tag[lane][0]   = lane_req_tag[lane];
      pipe_data[lane][0]  = '0;
      if (pipe_valid[lane][0]) begin
        tag = lane_req_tag[lane];
        row = tag[ENTRY_W-1:0];
        expected = lane_input(lane, row);
        if (tag[TAG_W-1:ENTRY_W] !== '0 || lane_req_keyid[lane] !== case_keyid(
                row
            ) || lane_req_key_sel[lane] !== lane_key_sel(
                lane
            ) || lane_req_internal[lane] !== 1'b0 || lane_req_data[lane] !== expected) begin
          report($sformatf(
                 "lane %0d request for entry %0d: key ID %h select %h internal %b data %h",
                 lane,
                 row,
                 lane_req_keyid[lane],
                 lane_req_key_sel[lane],
                 lane_req_internal[lane],
                 lane_req_data[lane]
                 ));
        end
        pipe_data[lane][0] = lane_output(lane, row) ^ lane_req_data[lane] ^ expected;
      end
    end
  endtask

  task automatic lanes_drive();
    logic [31:0] word;
    logic [DATA_W-1:0] line;
    for (int lane = 0; lane < LANES; lane++) begin
      random_word(word);
      lane_req_ready[lane] = rst_n && (busy || word[1:0] != 2'd0);
      lane_rsp_valid[lane] = pipe_valid[lane][LANE_LAT-1];
      lane_rsp_tag[lane] = pipe_valid[lane][LANE_LAT-1] ? pipe_tag[lane][LANE_LAT-1] : word[31:24];
      random_line(line);
      lane_rsp_data[lane] = pipe_valid[lane][LANE_LAT-1] ? pipe_data[lane][LANE_LAT-1] : line;
    end
  endtask

  task automatic lanes_flush();
    for (int lane = 0; lane < LANES; lane++) begin
      for (int stage = 0; stage < LANE_LAT; stage++) begin
        pipe_valid[lane][stage] = 1'b0;
      end
    end
  endtask

  // Tracker requests. A port moves to its next row once the last one was granted, and
  // drives random fields while it has nothing to send.
  task automatic tracker_drive();
    logic [31:0] word;
    logic [31:0] junk;
    logic [DATA_W-1:0] line;
    for (int lane = 0; lane < LANES; lane++) begin
      if (pipe_valid[lane][0]) begin
        next_row[lane] = (next_row[lane] + 1) % ROWS;
      end
    end
    random_word(word);
    random_word(junk);

    tw_valid = rst_n && (busy || word[0]);
    tw_entry = tw_valid ? ENTRY_W'(next_row[TWEAK]) : junk[6:0];
    tw_keyid = tw_valid ? case_keyid(next_row[TWEAK]) : junk[13:7];
    tw_line  = tw_valid ? case_line(next_row[TWEAK]) : {junk[31:30], lfsr_next(junk)};

    rd_valid = rst_n && (busy || word[1]);
    rd_entry = rd_valid ? ENTRY_W'(next_row[READ]) : junk[20:14];
    rd_keyid = rd_valid ? case_keyid(next_row[READ]) : junk[27:21];
    random_line(line);
    rd_data = rd_valid ? case_cipher(next_row[READ]) : line;
    random_line(line);
    rd_tweaks = rd_valid ? case_tweaks(next_row[READ]) : line;

    random_word(junk);
    wr_valid = rst_n && (busy || word[2]);
    wr_entry = wr_valid ? ENTRY_W'(next_row[WRITE]) : junk[6:0];
    wr_keyid = wr_valid ? case_keyid(next_row[WRITE]) : junk[13:7];
    random_line(line);
    wr_data = wr_valid ? case_plain(next_row[WRITE]) : line;
    random_line(line);
    wr_tweaks = wr_valid ? case_tweaks(next_row[WRITE]) : line;
  endtask

  // One clock of traffic, the lanes first because they see the grants of the last cycle
  task automatic step();
    @(posedge clk);
    #DRIVE_DELAY;
    lanes_step();
    if (!rst_n) begin
      lanes_flush();
    end
    tracker_drive();
    lanes_drive();
  endtask

  task automatic reset_phase();
    rst_n = 1'b0;
    repeat (RESET_CYCLES) step();
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("trace=%s", trace_name) || !$value$plusargs("cases=%s", cases_name)) begin
      $display("FAIL: needs +trace=<file> and +cases=<file>");
      $finish;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    $readmemh(cases_name, cases);
    trace = $fopen(trace_name, "w");
    cycle = 0;
    unknown_samples = 0;
    errors = 0;
    tracing = 1'b0;
    busy = 1'b0;
    lfsr = 32'h2468_ACE1 ^ (32'(seed) * 32'h9E37_79B9);
    if (lfsr == '0) begin
      lfsr = 32'h1;
    end
    for (int lane = 0; lane < LANES; lane++) begin
      next_row[lane] = lane * 5;
      checked[lane] = 0;
      lane_req_ready[lane] = 1'b0;
      lane_rsp_valid[lane] = 1'b0;
      lane_rsp_data[lane] = '0;
      lane_rsp_tag[lane] = '0;
    end
    lanes_flush();
    tw_valid = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    tw_entry = '0;
    rd_entry = '0;
    wr_entry = '0;
    tw_keyid = '0;
    rd_keyid = '0;
    wr_keyid = '0;
    tw_line = '0;
    rd_data = '0;
    rd_tweaks = '0;
    wr_data = '0;
    wr_tweaks = '0;

    // Reset from unknown state, traced from its third clock. The delay line outputs of a
    // netlist hold X until they are read, and the check below shows that they did.
    rst_n = 1'b0;
    #1;
    started_unknown = ((^rd_rsp_data) === 1'bx);
    repeat (TRACE_FROM) step();
    tracing = 1'b1;
    repeat (RESET_CYCLES - TRACE_FROM) step();
    rst_n = 1'b1;

    // Random traffic, every port and lane at full rate, then a reset with grants in flight
    repeat (RANDOM_CYCLES) step();
    busy = 1'b1;
    repeat (FULL_RATE_CYCLES) step();
    busy = 1'b0;
    repeat (LANE_LAT / 2) step();
    reset_phase();
    repeat (RANDOM_CYCLES) step();

    // Let the last grants come back
    tw_valid = 1'b0;
    rd_valid = 1'b0;
    wr_valid = 1'b0;
    repeat (LANE_LAT + 2) begin
      @(posedge clk);
      #DRIVE_DELAY;
      lanes_step();
      lanes_drive();
    end
    tracing = 1'b0;
    $fclose(trace);
    $display(
        "cycles %0d unknown_samples %0d started_unknown %0d checked_tweak %0d checked_read %0d checked_write %0d errors %0d",
        cycle, unknown_samples, started_unknown, checked[TWEAK], checked[READ], checked[WRITE],
        errors);
    if (unknown_samples != 0) begin
      $display("FAIL: outputs unknown in %0d traced cycles", unknown_samples);
    end
    if (errors != 0) begin
      $display("FAIL: %0d errors against the OpenSSL cases", errors);
    end
    $finish;
  end

endmodule
