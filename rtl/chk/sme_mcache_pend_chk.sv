// Assertions bound into both metadata pending tables
module sme_mcache_pend_chk
  import sme_meta_pkg::*;
#(
    parameter int unsigned REQ_W = 64
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                  pick_valid,
    input logic [SME_PEND_W-1:0] pick,
    input logic [     REQ_W-1:0] pick_req,
    input logic                  pick_fail,
    input logic                  pick_take,
    input logic [  SME_PEND_W:0] free_count,
    input logic [SME_PEND_W-1:0] new_slot,
    input logic                  write,
    input logic [SME_PEND_W-1:0] write_slot,
    input logic [     REQ_W-1:0] write_req,
    input logic                  free,
    input logic [SME_PEND_W-1:0] free_slot,
    input logic [  SME_PEND-1:0] valid,
    input logic [  SME_PEND-1:0] ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [SME_PEND-1:0] parked;
  logic [SME_PEND-1:0] taken;
  logic [   REQ_W-1:0] request [SME_PEND];
  logic [SME_PEND-1:0] touched;
  logic [SME_PEND-1:0] below_pick;
  logic [SME_PEND-1:0] below_new;

  always_comb begin
    for (int p = 0; p < SME_PEND; p++) begin
      touched[p] = clear || (pick_take && pick == SME_PEND_W'(p))
          || (write && write_slot == SME_PEND_W'(p)) || (free && free_slot == SME_PEND_W'(p));
      below_pick[p] = (p < int'(pick));
      below_new[p] = (p < int'(new_slot));
    end
  end

  // Shadow of every slot, in the order the table applies its updates
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      parked <= '0;
      taken  <= '0;
    end else begin
      if (pick_take && pick_valid) begin
        taken[pick] <= 1'b1;
        if (pick_fail) parked[pick] <= 1'b0;
      end
      if (write) begin
        parked[write_slot]  <= 1'b1;
        taken[write_slot]   <= 1'b0;
        request[write_slot] <= write_req;
      end
      if (free) parked[free_slot] <= 1'b0;
    end
  end

  // The banks pick only what is offered, park into a free slot or the slot they took, and
  // free only a slot they took
  a_pend_pick_offered :
  assert property (pick_take |-> pick_valid);
  a_pend_write_slot :
  assert property (write |-> !parked[write_slot] || taken[write_slot]);
  a_pend_free_slot :
  assert property (free |-> parked[free_slot] && taken[free_slot]);

  // Nothing lost, nothing made up, and a taken slot is not offered again
  a_pend_owned :
  assert property (valid == parked);
  a_pend_pick_once :
  assert property (pick_valid |-> parked[pick] && !taken[pick] && pick_req == request[pick]);

  // The pick is the lowest-indexed woken entry, and a woken entry stays woken until picked
  a_pend_pick_lowest :
  assert property (pick_valid == (ready != '0) && (!pick_valid || ready[pick])
      && (ready & below_pick) == '0);
  for (genvar p = 0; p < SME_PEND; p++) begin : g_slot
    a_pend_woken_kept :
    assert property (ready[p] && !touched[p] |=> ready[p]);
  end

  // Free count and the lowest free slot
  a_pend_free_count :
  assert property (int'(free_count) == $countones(
      ~valid
  ) && (free_count == '0 || !valid[new_slot]) && (~valid & below_new) == '0);

endmodule

bind sme_mcache_pend sme_mcache_pend_chk #(
    .REQ_W(REQ_W)
) u_pend_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear     (clear),
    .pick_valid(pick_valid),
    .pick      (pick),
    .pick_req  (pick_req),
    .pick_fail (pick_fail),
    .pick_take (pick_take),
    .free_count(free_count),
    .new_slot  (new_slot),
    .write     (write),
    .write_slot(write_slot),
    .write_req (write_req),
    .free      (free),
    .free_slot (free_slot),
    .valid     (valid),
    .ready     (ready)
);
