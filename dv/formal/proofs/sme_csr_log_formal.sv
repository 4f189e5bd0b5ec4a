// Formal harness of sme_csr_log
module sme_csr_log_formal
  import sme_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic           [2:0] valid,
    input sme_log_class_e [2:0] log_class,
    input sme_line_t      [2:0] line,
    input sme_keyid_t     [2:0] keyid,
    input logic                 pop,
    input logic                 pick,
    input logic           [1:0] pick_source
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned LOST_W = 16;
  localparam int unsigned OWED_W = LOST_W + 2;
  localparam int unsigned TOKEN_W = $bits(sme_log_class_e) + SME_LINE_W + SME_KEYID_W;

  sme_log_if log_in ();
  sme_log_if log_trk ();
  sme_log_if log_meta ();

  logic                        head_valid;
  sme_log_class_e              head_class;
  sme_line_t                   head_line;
  sme_keyid_t                  head_keyid;
  logic           [       4:0] count;
  logic           [LOST_W-1:0] lost_count;
  logic                        added;
  logic                        lost;

  assign log_in.valid       = valid[0];
  assign log_in.log_class   = log_class[0];
  assign log_in.line        = line[0];
  assign log_in.keyid       = keyid[0];
  assign log_trk.valid      = valid[1];
  assign log_trk.log_class  = log_class[1];
  assign log_trk.line       = line[1];
  assign log_trk.keyid      = keyid[1];
  assign log_meta.valid     = valid[2];
  assign log_meta.log_class = log_class[2];
  assign log_meta.line      = line[2];
  assign log_meta.keyid     = keyid[2];

  sme_csr_log u_log (
      .clk       (clk),
      .rst_n     (rst_n),
      .log_in    (log_in),
      .log_trk   (log_trk),
      .log_meta  (log_meta),
      .pop       (pop),
      .head_valid(head_valid),
      .head_class(head_class),
      .head_line (head_line),
      .head_keyid(head_keyid),
      .count     (count),
      .lost_count(lost_count),
      .added     (added),
      .lost      (lost)
  );

  logic               started = 1'b0;
  logic [ OWED_W-1:0] owed;
  logic [        1:0] pushes;
  logic               popped;
  logic               was_lost;
  logic               was_popped;
  logic               tracking;
  logic [        4:0] ahead;
  logic [TOKEN_W-1:0] token;
  logic [TOKEN_W-1:0] head;
  logic [TOKEN_W-1:0] picked;
  logic               take;

  assign pushes = 2'(valid[0]) + 2'(valid[1]) + 2'(valid[2]);
  assign popped = pop && head_valid;
  assign head   = {head_class, head_line, head_keyid};
  assign picked = {log_class[pick_source], line[pick_source], keyid[pick_source]};
  assign take   = pick && pick_source != 2'd3 && u_log.write[pick_source];

  // Start from reset
  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Pushes less pops, saturating far above what the log can hold
  always_ff @(posedge clk) begin
    started    <= 1'b1;
    was_lost   <= rst_n && lost;
    was_popped <= popped;
    if (!rst_n) begin
      owed <= '0;
    end else if (owed < OWED_W'(1 << (OWED_W - 1))) begin
      owed <= owed + OWED_W'(pushes) - OWED_W'(popped);
    end
  end

  // One tracked entry and the entries ahead of it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking <= 1'b0;
    end else begin
      if (tracking && popped) begin
        if (ahead == '0) tracking <= 1'b0;
        ahead <= ahead - 1'b1;
      end
      if (!tracking && take) begin
        tracking <= 1'b1;
        ahead    <= count + 5'(u_log.position[pick_source]) - 5'(popped);
        token    <= picked;
      end
    end
  end

  always_comb begin
    if (started && rst_n) begin
      assert (count <= 5'(DEPTH));
      assert (head_valid == (count != '0));

      // Entries plus the lost count equal the pushes less the pops, until the lost count
      // saturates. It never saturates early.
      if (lost_count != '1) assert (owed == OWED_W'(count) + OWED_W'(lost_count));
      assert (owed >= OWED_W'(count) + OWED_W'(lost_count));

      // The tracked entry sits behind the entries of earlier cycles and earlier sources and
      // leaves in its turn with its data
      if (tracking) assert (ahead < count);
      if (tracking && popped && ahead == '0) assert (head == token);

      // Induction helpers
      if (tracking) assert (u_log.mem[4'(u_log.rd_ptr+4'(ahead))] == token);
      assert (4'(u_log.wr_ptr - u_log.rd_ptr) == count[3:0]);

      // A push is lost only when the log fills in that cycle
      if (was_lost) assert (count == 5'(DEPTH) - 5'(was_popped));
    end
  end

endmodule
