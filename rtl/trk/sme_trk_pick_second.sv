// Second stage of the tracker's round-robin picks, before the take
module sme_trk_pick_second #(
    parameter  int unsigned N        = 128,
    parameter  int unsigned GROUP    = 8,
    localparam int unsigned IDX_W    = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned GROUPS   = N / GROUP,
    localparam int unsigned GSEL_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned MEMBER_W = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    input  logic [       N-1:0] first_q,
    input  logic [       N-1:0] second_q,
    input  logic [  GSEL_W-1:0] ptr_q,
    input  logic [       N-1:0] req_now,
    input  logic [       N-1:0] attr,
    output logic [       N-1:0] cand,
    output logic [  GROUPS-1:0] group_sel,
    output logic [       N-1:0] chosen,
    output logic                chosen_any,
    output logic                chosen_attr,
    output logic [   IDX_W-1:0] chosen_idx,
    output logic [  GSEL_W-1:0] chosen_group,
    output logic [MEMBER_W-1:0] chosen_member
);

  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_attr;
  logic [GROUPS-1:0] group_after;

  function automatic logic [GROUPS-1:0] lowest_group(logic [GROUPS-1:0] bits);
    return bits & (~bits + GROUPS'(1));
  endfunction

  // Stale first choices fall back to the group's second
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      if (|(first_q[g*GROUP+:GROUP] & req_now[g*GROUP+:GROUP])) begin
        cand[g*GROUP+:GROUP] = first_q[g*GROUP+:GROUP] & req_now[g*GROUP+:GROUP];
      end else begin
        cand[g*GROUP+:GROUP] = second_q[g*GROUP+:GROUP] & req_now[g*GROUP+:GROUP];
      end
      group_any[g]   = |cand[g*GROUP+:GROUP];
      group_attr[g]  = |(cand[g*GROUP+:GROUP] & attr[g*GROUP+:GROUP]);
      group_after[g] = group_any[g] && (GSEL_W'(g) >= ptr_q);
    end
  end

  assign group_sel   = (|group_after) ? lowest_group(group_after) : lowest_group(group_any);
  assign chosen_any  = |group_any;
  assign chosen_attr = |(group_attr & group_sel);

  always_comb begin
    chosen_group = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_sel[g]) begin
        chosen_group = chosen_group | GSEL_W'(g);
      end
      chosen[g*GROUP+:GROUP] = cand[g*GROUP+:GROUP] & {GROUP{group_sel[g]}};
    end
  end

  // Winner's index and member
  always_comb begin
    chosen_idx    = '0;
    chosen_member = '0;
    for (int i = 0; i < N; i++) begin
      if (chosen[i]) begin
        chosen_idx    = chosen_idx | IDX_W'(i);
        chosen_member = chosen_member | MEMBER_W'(i % GROUP);
      end
    end
  end

endmodule
