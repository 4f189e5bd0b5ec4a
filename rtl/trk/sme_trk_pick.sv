// Round-robin pick of one request per clock, in two stages. The first stage keeps
// the next two requests of every group after that group's last winner; the second
// drops those that no longer request and takes the first group after the last
// winning group. Because the winner's state changes in the cycle it is picked, a
// stale first-stage choice is simply replaced by its group's second. One attribute
// bit of the winner comes out with it.
module sme_trk_pick #(
    parameter int unsigned N = 128,
    parameter int unsigned GROUP = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] req_now,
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

  logic [N-1:0] first_q;
  logic [N-1:0] second_q;
  logic [GSEL_W-1:0] ptr_q;
  logic [N-1:0] cand;
  logic [N-1:0] win;
  logic chosen_any;
  logic chosen_attr;
  logic [GROUPS-1:0] group_sel;
  logic [GSEL_W-1:0] group_idx;
  logic [IDX_W-1:0] chosen_idx;
  logic [MEMBER_W-1:0] member_idx;

  sme_trk_pick_first #(
      .N    (N),
      .GROUP(GROUP)
  ) u_first (
      .clk           (clk),
      .rst_n         (rst_n),
      .req           (req),
      .advance       (pick_valid),
      .advance_group (group_idx),
      .advance_member(member_idx),
      .first_q       (first_q),
      .second_q      (second_q),
      .any_q         (any_q),
      .ptr_q         (ptr_q)
  );

  sme_trk_pick_second #(
      .N    (N),
      .GROUP(GROUP)
  ) u_second (
      .first_q      (first_q),
      .second_q     (second_q),
      .ptr_q        (ptr_q),
      .req_now      (req_now),
      .attr         (attr),
      .cand         (cand),
      .group_sel    (group_sel),
      // The one-hot is formed with the take below
      /* verilator lint_off PINCONNECTEMPTY */
      .chosen       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .chosen_any   (chosen_any),
      .chosen_attr  (chosen_attr),
      .chosen_idx   (chosen_idx),
      .chosen_group (group_idx),
      .chosen_member(member_idx)
  );

  // Take
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      win[g*GROUP+:GROUP] = cand[g*GROUP+:GROUP] & {GROUP{group_sel[g] && take}};
    end
  end

  assign pick_onehot = win;
  assign pick_valid  = take && chosen_any;
  assign pick_attr   = chosen_attr;

  // The index is encoded before the take, which often comes late, and gated after
  assign pick_idx    = chosen_idx & {IDX_W{take}};

endmodule
