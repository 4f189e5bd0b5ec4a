// Hazard and order links of one new request, two stages after allocation. Stage B
// compares the line against every entry and posted write, and the read ID against
// every read. Stage C keeps the matches that are still the tail of their chain and
// writes the forward link into the predecessor. An older request allocated in the
// same clock (the write, seen from the read) is linked directly, and a match whose
// write moved into the posted-write table in between follows it there.
module sme_trk_link
  import sme_pkg::*;
#(
    parameter int unsigned NUM_TRK = 128,
    parameter int unsigned NUM_PWT = 128,
    parameter bit ID_CHAIN = 1'b1,
    parameter bit PARTNER_OLDER = 1'b1,
    localparam int unsigned IDX_W = $clog2(NUM_TRK),
    localparam int unsigned PWT_W = $clog2(NUM_PWT)
) (
    input logic clk,
    input logic rst_n,

    // Request, in its allocation cycle
    input logic                    in_valid,
    input logic        [IDX_W-1:0] in_idx,
    input sme_line_t               in_line,
    input sme_axi_id_t             in_axi_id,
    input logic                    in_chain,
    input logic                    part_valid,
    input logic        [IDX_W-1:0] part_idx,
    input sme_line_t               part_line,

    // Entries and posted writes
    input logic        [NUM_TRK-1:0] e_valid,
    input logic        [NUM_TRK-1:0] e_wr,
    input sme_line_t   [NUM_TRK-1:0] e_line,
    input sme_axi_id_t [NUM_TRK-1:0] e_axi_id,
    input logic        [NUM_TRK-1:0] e_llive,
    input logic        [NUM_TRK-1:0] e_lsucc_valid,
    input logic        [NUM_TRK-1:0] e_isucc_valid,
    input logic        [NUM_TRK-1:0] e_id_live,
    input logic        [NUM_PWT-1:0] p_valid,
    input sme_line_t   [NUM_PWT-1:0] p_line,
    input logic        [NUM_PWT-1:0] p_has_succ,

    // Chain exits in the link cycle
    input logic [NUM_TRK-1:0] fin_e,
    input logic [NUM_PWT-1:0] fin_p,

    // Write posted in the previous cycle
    input logic             post_q_valid,
    input logic [IDX_W-1:0] post_q_idx,
    input logic [PWT_W-1:0] post_q_slot,

    // Result
    output logic               out_valid,
    output logic [  IDX_W-1:0] out_idx,
    output logic               out_wait,
    output logic               out_head,
    output logic [NUM_TRK-1:0] lpred_e,
    output logic [NUM_PWT-1:0] lpred_p,
    output logic [NUM_TRK-1:0] ipred_e
);

  // Stage B registers
  logic                      b_valid;
  logic        [  IDX_W-1:0] b_idx;
  sme_line_t                 b_line;
  sme_axi_id_t               b_axi_id;
  logic                      b_chain;
  logic                      b_part_valid;
  logic        [  IDX_W-1:0] b_part_idx;
  sme_line_t                 b_part_line;

  // Stage C registers
  logic                      c_valid;
  logic        [  IDX_W-1:0] c_idx;
  logic                      c_chain;
  logic                      c_follow;
  logic        [  IDX_W-1:0] c_part_idx;
  logic        [NUM_TRK-1:0] c_eq_e;
  logic        [NUM_PWT-1:0] c_eq_p;
  logic        [NUM_TRK-1:0] c_eq_id;

  logic        [NUM_TRK-1:0] eq_e;
  logic        [NUM_PWT-1:0] eq_p;
  logic        [NUM_TRK-1:0] eq_id;
  logic                      follow;
  logic        [NUM_TRK-1:0] cand_e;
  logic        [NUM_PWT-1:0] cand_p;
  logic        [NUM_PWT-1:0] moved;
  logic        [NUM_TRK-1:0] cand_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_valid <= 1'b0;
      c_valid <= 1'b0;
    end else begin
      b_valid <= in_valid;
      c_valid <= b_valid;
    end
  end

  always_ff @(posedge clk) begin
    b_idx        <= in_idx;
    b_line       <= in_line;
    b_axi_id     <= in_axi_id;
    b_chain      <= in_chain;
    b_part_valid <= part_valid;
    b_part_idx   <= part_idx;
    b_part_line  <= part_line;
  end

  // Stage B, compares only
  always_comb begin
    for (int i = 0; i < NUM_TRK; i++) begin
      eq_e[i] = e_valid[i] && (e_line[i] == b_line) && (b_idx != IDX_W'(i));
      if (!PARTNER_OLDER && b_part_valid && (b_part_idx == IDX_W'(i))) begin
        eq_e[i] = 1'b0;
      end
      eq_id[i] = ID_CHAIN && e_valid[i] && !e_wr[i] && (e_axi_id[i] == b_axi_id) &&
                 (b_idx != IDX_W'(i));
    end
    for (int s = 0; s < NUM_PWT; s++) begin
      eq_p[s] = p_valid[s] && (p_line[s] == b_line);
    end
  end

  assign follow = PARTNER_OLDER && b_part_valid && (b_part_line == b_line);

  always_ff @(posedge clk) begin
    c_idx      <= b_idx;
    c_chain    <= b_chain;
    c_follow   <= follow;
    c_part_idx <= b_part_idx;
    c_eq_e     <= eq_e;
    c_eq_p     <= eq_p;
    c_eq_id    <= eq_id;
  end

  // Stage C, tail of each chain
  always_comb begin
    moved = '0;
    if (post_q_valid && c_eq_e[post_q_idx]) begin
      moved[post_q_slot] = 1'b1;
    end
  end

  always_comb begin
    cand_e = c_eq_e & e_llive & ~e_lsucc_valid & ~fin_e;
    cand_p = (c_eq_p | moved) & p_valid & ~p_has_succ & ~fin_p;
    if (c_follow) begin
      cand_e = '0;
      cand_e[c_part_idx] = 1'b1;
      cand_p = '0;
    end
    if (!c_valid || !c_chain) begin
      cand_e = '0;
      cand_p = '0;
    end
    cand_id = c_valid ? (c_eq_id & e_id_live & ~e_isucc_valid) : '0;
  end

  assign out_valid = c_valid;
  assign out_idx   = c_idx;
  assign out_wait  = (|cand_e) || (|cand_p);
  assign out_head  = !(|cand_id);
  assign lpred_e   = cand_e;
  assign lpred_p   = cand_p;
  assign ipred_e   = cand_id;

endmodule
