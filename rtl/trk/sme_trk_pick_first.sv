// First stage and pointers of the tracker's round-robin picks
module sme_trk_pick_first #(
    parameter  int unsigned N        = 128,
    parameter  int unsigned GROUP    = 8,
    localparam int unsigned GROUPS   = N / GROUP,
    localparam int unsigned GSEL_W   = (GROUPS > 1) ? $clog2(GROUPS) : 1,
    localparam int unsigned MEMBER_W = (GROUP > 1) ? $clog2(GROUP) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [       N-1:0] req,
    input  logic                advance,
    input  logic [  GSEL_W-1:0] advance_group,
    input  logic [MEMBER_W-1:0] advance_member,
    output logic [       N-1:0] first_q,
    output logic [       N-1:0] second_q,
    output logic                any_q,
    output logic [  GSEL_W-1:0] ptr_q
);

  logic [N-1:0] first_d;
  logic [N-1:0] second_d;
  logic [GROUPS-1:0][MEMBER_W-1:0] member_ptr_q;

  if ((N % GROUP != 0) || (GROUP & (GROUP - 1)) != 0) begin : g_size_check
    $error("sme_trk_pick_first: GROUP must be a power of two that divides N");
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

  // Next two requests of every group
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

  // Pointers past the last winner
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q        <= '0;
      member_ptr_q <= '0;
    end else if (advance) begin
      ptr_q <= (advance_group == GSEL_W'(GROUPS - 1)) ? '0 : advance_group + 1'b1;
      member_ptr_q[advance_group] <= advance_member + 1'b1;
    end
  end

endmodule
