// Round-robin pick like sme_trk_pick, for a requester whose requests this cycle hang on
// one late select. We run the second stage for both request vectors side by side and
// choose between the two results at the end, so the select and the take only pass a
// mux and an AND on their way to the index. The first stage and the pointers are
// shared, and the winner is the one sme_trk_pick would give for the selected vector.
module sme_trk_pick_dual #(
    parameter int unsigned N = 128,
    parameter int unsigned GROUP = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] req_now_high,
    input  logic [    N-1:0] req_now_low,
    input  logic             select_high,
    input  logic [    N-1:0] attr,
    input  logic             take,
    output logic             pick_valid,
    output logic [    N-1:0] pick_onehot,
    output logic [IDX_W-1:0] pick_idx,
    output logic             pick_attr,
    output logic             any_q
);

  localparam int unsigned GROUPS = N / GROUP;
  localparam int unsigned GSEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam int unsigned MEMBER_W = (GROUP > 1) ? $clog2(GROUP) : 1;
  localparam int unsigned OUTCOMES = 2;

  logic [N-1:0] first_q;
  logic [N-1:0] second_q;
  logic [GSEL_W-1:0] ptr_q;

  // Second stage, one set per outcome (0 low, 1 high)
  logic [OUTCOMES-1:0][N-1:0] req_now;
  logic [OUTCOMES-1:0][N-1:0] chosen;
  logic [OUTCOMES-1:0][GSEL_W-1:0] group_idx;
  logic [OUTCOMES-1:0][IDX_W-1:0] chosen_idx;
  logic [OUTCOMES-1:0][MEMBER_W-1:0] chosen_member;
  logic [OUTCOMES-1:0] chosen_any;
  logic [OUTCOMES-1:0] chosen_attr;

  logic [N-1:0] sel_chosen;
  logic [IDX_W-1:0] sel_idx;
  logic [GSEL_W-1:0] sel_group;
  logic [MEMBER_W-1:0] sel_member;

  sme_trk_pick_first #(
      .N    (N),
      .GROUP(GROUP)
  ) u_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .req           (req),
      .advance       (pick_valid),
      .advance_group (sel_group),
      .advance_member(sel_member),
      .first_q       (first_q),
      .second_q      (second_q),
      .any_q         (any_q),
      .ptr_q         (ptr_q)
  );

  // Stage two for both outcomes, before the take
  assign req_now[0] = req_now_low;
  assign req_now[1] = req_now_high;

  for (genvar o = 0; o < OUTCOMES; o++) begin : g_outcome
    sme_trk_pick_second #(
        .N    (N),
        .GROUP(GROUP)
    ) u_second (
        .first_q      (first_q),
        .second_q     (second_q),
        .ptr_q        (ptr_q),
        .req_now      (req_now[o]),
        .attr         (attr),
        // The one-hot comes from chosen here
        /* verilator lint_off PINCONNECTEMPTY */
        .cand         (),
        .group_sel    (),
        /* verilator lint_on PINCONNECTEMPTY */
        .chosen       (chosen[o]),
        .chosen_any   (chosen_any[o]),
        .chosen_attr  (chosen_attr[o]),
        .chosen_idx   (chosen_idx[o]),
        .chosen_group (group_idx[o]),
        .chosen_member(chosen_member[o])
    );
  end

  // Late select, then the take
  assign sel_chosen = select_high ? chosen[1] : chosen[0];
  assign sel_idx = select_high ? chosen_idx[1] : chosen_idx[0];
  assign sel_group = select_high ? group_idx[1] : group_idx[0];
  assign sel_member = select_high ? chosen_member[1] : chosen_member[0];

  assign pick_valid = take && (select_high ? chosen_any[1] : chosen_any[0]);
  assign pick_onehot = sel_chosen & {N{take}};
  assign pick_idx = sel_idx & {IDX_W{take}};
  assign pick_attr = select_high ? chosen_attr[1] : chosen_attr[0];

endmodule
