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

  logic [N-1:0] first_d;
  logic [N-1:0] second_d;
  logic [N-1:0] first_q;
  logic [N-1:0] second_q;
  logic [N-1:0] cand;
  logic [N-1:0] win;
  logic [N-1:0] chosen;
  logic [GROUPS-1:0] group_any;
  logic [GROUPS-1:0] group_attr;
  logic [GROUPS-1:0] group_after;
  logic [GROUPS-1:0] group_sel;
  logic [GSEL_W-1:0] group_idx;
  logic [GSEL_W-1:0] ptr_q;
  logic [GROUPS-1:0][MEMBER_W-1:0] member_ptr_q;
  logic [MEMBER_W-1:0] member_idx;

  if ((N % GROUP != 0) || (GROUP & (GROUP - 1)) != 0) begin : g_size_check
    $error("sme_trk_pick: GROUP must be a power of two that divides N");
  end

  function automatic logic [GROUP-1:0] lowest_in_group(logic [GROUP-1:0] bits);
    return bits & (~bits + GROUP'(1));
  endfunction

  // Rotations by the group's pointer, so that "lowest" means "next after the last winner"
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

  // Stage two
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

  assign group_sel = (|group_after) ? lowest_group(group_after) : lowest_group(group_any);

  always_comb begin
    group_idx = '0;
    for (int g = 0; g < GROUPS; g++) begin
      if (group_sel[g]) begin
        group_idx = group_idx | GSEL_W'(g);
      end
    end
  end

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      win[g*GROUP+:GROUP] = cand[g*GROUP+:GROUP] & {GROUP{group_sel[g] && take}};
      chosen[g*GROUP+:GROUP] = cand[g*GROUP+:GROUP] & {GROUP{group_sel[g]}};
    end
  end

  assign pick_onehot = win;
  assign pick_valid  = take && (|group_any);
  assign pick_attr   = |(group_attr & group_sel);

  // The index is encoded before the take, which often comes late, and gated after
  always_comb begin
    pick_idx   = '0;
    member_idx = '0;
    for (int i = 0; i < N; i++) begin
      if (chosen[i]) begin
        pick_idx   = pick_idx | IDX_W'(i);
        member_idx = member_idx | MEMBER_W'(i % GROUP);
      end
    end
    pick_idx = pick_idx & {IDX_W{take}};
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q        <= '0;
      member_ptr_q <= '0;
    end else if (pick_valid) begin
      ptr_q <= (group_idx == GSEL_W'(GROUPS - 1)) ? '0 : group_idx + 1'b1;
      member_ptr_q[group_idx] <= member_idx + 1'b1;
    end
  end

endmodule
