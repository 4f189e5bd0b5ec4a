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

  logic [N-1:0] first_d;
  logic [N-1:0] second_d;
  logic [N-1:0] first_q;
  logic [N-1:0] second_q;
  logic [GSEL_W-1:0] ptr_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] member_ptr_q;

  // Second stage, one set per outcome (0 low, 1 high)
  logic [OUTCOMES-1:0][N-1:0] req_now;
  logic [OUTCOMES-1:0][N-1:0] cand;
  logic [OUTCOMES-1:0][N-1:0] chosen;
  logic [OUTCOMES-1:0][GROUPS-1:0] group_any;
  logic [OUTCOMES-1:0][GROUPS-1:0] group_attr;
  logic [OUTCOMES-1:0][GROUPS-1:0] group_after;
  logic [OUTCOMES-1:0][GROUPS-1:0] group_sel;
  logic [OUTCOMES-1:0][GSEL_W-1:0] group_idx;
  logic [OUTCOMES-1:0][IDX_W-1:0] chosen_idx;
  logic [OUTCOMES-1:0][MEMBER_W-1:0] chosen_member;
  logic [OUTCOMES-1:0] chosen_any;
  logic [OUTCOMES-1:0] chosen_attr;

  logic [N-1:0] sel_chosen;
  logic [IDX_W-1:0] sel_idx;
  logic [GSEL_W-1:0] sel_group;
  logic [MEMBER_W-1:0] sel_member;

  if ((N % GROUP != 0) || (GROUP & (GROUP - 1)) != 0) begin : g_size_check
    $error("sme_trk_pick_dual: GROUP must be a power of two that divides N");
  end

  function automatic logic [GROUP-1:0] lowest_in_group(logic [GROUP-1:0] bits);
    return bits & (~bits + GROUP'(1));
  endfunction

  function automatic logic [GROUP-1:0] rotate_down(logic [GROUP-1:0] bits, logic [MEMBER_W-1:0] by);
    return GROUP'({bits, bits} >> by);
  endfunction

  function automatic logic [GROUP-1:0] rotate_up(logic [GROUP-1:0] bits, logic [MEMBER_W-1:0] by);
    return rotate_down(bits, MEMBER_W'(0) - by);
  endfunction

  function automatic logic [GROUPS-1:0] lowest_group(logic [GROUPS-1:0] bits);
    return bits & (~bits + GROUPS'(1));
  endfunction

  // Stage one
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      logic [GROUP-1:0] turned;
      logic [GROUP-1:0] first_turned;
      turned = rotate_down(req[g*GROUP+:GROUP], member_ptr_q[g]);
      first_turned = lowest_in_group(turned);
      first_d[g*GROUP+:GROUP] = rotate_up(first_turned, member_ptr_q[g]);
      second_d[g*GROUP+:GROUP] =
          rotate_up(lowest_in_group(turned & ~first_turned), member_ptr_q[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q  <= '0;
      second_q <= '0;
      any_q    <= 1'b0;
    end else begin
      first_q  <= first_d;
      second_q <= second_d;
      any_q    <= |req;
    end
  end

  // Stage two for both outcomes, before the take
  assign req_now[0] = req_now_low;
  assign req_now[1] = req_now_high;

  always_comb begin
    for (int o = 0; o < OUTCOMES; o++) begin
      for (int g = 0; g < GROUPS; g++) begin
        if (|(first_q[g*GROUP+:GROUP] & req_now[o][g*GROUP+:GROUP])) begin
          cand[o][g*GROUP+:GROUP] = first_q[g*GROUP+:GROUP] & req_now[o][g*GROUP+:GROUP];
        end else begin
          cand[o][g*GROUP+:GROUP] = second_q[g*GROUP+:GROUP] & req_now[o][g*GROUP+:GROUP];
        end
        group_any[o][g]   = |cand[o][g*GROUP+:GROUP];
        group_attr[o][g]  = |(cand[o][g*GROUP+:GROUP] & attr[g*GROUP+:GROUP]);
        group_after[o][g] = group_any[o][g] && (GSEL_W'(g) >= ptr_q);
      end

      group_sel[o] = (|group_after[o]) ? lowest_group(group_after[o]) : lowest_group(group_any[o]);
      chosen_any[o] = |group_any[o];
      chosen_attr[o] = |(group_attr[o] & group_sel[o]);

      group_idx[o] = '0;
      for (int g = 0; g < GROUPS; g++) begin
        if (group_sel[o][g]) begin
          group_idx[o] = group_idx[o] | GSEL_W'(g);
        end
        chosen[o][g*GROUP+:GROUP] = cand[o][g*GROUP+:GROUP] & {GROUP{group_sel[o][g]}};
      end

      chosen_idx[o] = '0;
      chosen_member[o] = '0;
      for (int i = 0; i < N; i++) begin
        if (chosen[o][i]) begin
          chosen_idx[o] = chosen_idx[o] | IDX_W'(i);
          chosen_member[o] = chosen_member[o] | MEMBER_W'(i % GROUP);
        end
      end
    end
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q        <= '0;
      member_ptr_q <= '0;
    end else if (pick_valid) begin
      ptr_q <= (sel_group == GSEL_W'(GROUPS - 1)) ? '0 : sel_group + 1'b1;
      member_ptr_q[sel_group] <= sel_member + 1'b1;
    end
  end

endmodule
