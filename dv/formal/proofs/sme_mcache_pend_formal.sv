// Formal harness of sme_mcache_pend. One slot, chosen freely, is followed through the table.
module sme_mcache_pend_formal
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned REQ_W      = 3,
    parameter bit          FAIL_WRITE = 1'b1
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           clear,
    input logic          [ SME_MSHRS-1:0] mshr_free,
    input logic          [ SME_MSHRS-1:0] mshr_failed,
    input logic          [    SME_WB-1:0] wb_free,
    input logic                           progress,
    input logic                           pick_take,
    input logic                           write,
    input logic          [SME_PEND_W-1:0] write_slot,
    input logic          [     REQ_W-1:0] write_req,
    input sme_wait_e                      write_kind,
    input sme_mshr_idx_t                  write_idx,
    input logic                           write_go,
    input logic                           free,
    input logic          [SME_PEND_W-1:0] free_slot,
    input logic          [SME_PEND_W-1:0] watch
);

  logic                  pick_valid;
  logic [SME_PEND_W-1:0] pick;
  logic [     REQ_W-1:0] pick_req;
  logic                  pick_fail;
  logic [  SME_PEND_W:0] free_count;
  logic [SME_PEND_W-1:0] new_slot;
  logic [  SME_PEND-1:0] valid;
  logic [     REQ_W-1:0] held       [SME_PEND];

  sme_mcache_pend #(
      .REQ_W     (REQ_W),
      .FAIL_WRITE(FAIL_WRITE)
  ) u_pend (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .mshr_free  (mshr_free),
      .mshr_failed(mshr_failed),
      .wb_free    (wb_free),
      .progress   (progress),
      .pick_valid (pick_valid),
      .pick       (pick),
      .pick_req   (pick_req),
      .pick_fail  (pick_fail),
      .pick_take  (pick_take),
      .free_count (free_count),
      .new_slot   (new_slot),
      .write      (write),
      .write_slot (write_slot),
      .write_req  (write_req),
      .write_kind (write_kind),
      .write_idx  (write_idx),
      .write_go   (write_go),
      .free       (free),
      .free_slot  (free_slot),
      .valid      (valid),
      .held       (held)
  );

  logic                  started = 1'b0;
  logic [SME_PEND_W-1:0] watch_prev;
  logic                  parked;
  logic                  taken;
  logic [     REQ_W-1:0] request;
  logic                  was_ready;
  logic                  touched;
  logic                  picked;
  logic [  SME_PEND_W:0] empty;
  logic                  lower_ready;

  assign picked = pick_take && pick_valid && (pick == watch);

  // Start from reset, watch one slot
  always_comb begin
    if (!started) assume (!rst_n);
    if (started) assume (watch == watch_prev);
  end

  // The banks pick only what is offered, park into a free slot or the slot they took, and
  // free only a slot they took
  always_comb begin
    if (pick_take) assume (pick_valid);
    if (write && write_slot == watch) assume (!parked || taken);
    if (free && free_slot == watch) assume (parked && taken);
  end

  // Shadow of the watched slot, in the order the table applies its updates
  always_ff @(posedge clk) begin
    started <= 1'b1;
    watch_prev <= watch;
    was_ready <= u_pend.ready[watch];
    touched    <= picked || (write && write_slot == watch) || (free && free_slot == watch)
        || clear || !rst_n;
    if (!rst_n || clear) begin
      parked <= 1'b0;
      taken  <= 1'b0;
    end else begin
      if (picked) begin
        taken <= 1'b1;
        if (pick_fail) parked <= 1'b0;
      end
      if (write && write_slot == watch) begin
        parked  <= 1'b1;
        taken   <= 1'b0;
        request <= write_req;
      end
      if (free && free_slot == watch) parked <= 1'b0;
    end
  end

  always_comb begin
    empty = '0;
    lower_ready = 1'b0;
    for (int p = 0; p < SME_PEND; p++) begin
      empty = empty + (SME_PEND_W + 1)'(!valid[p]);
      if (p < int'(watch) && u_pend.ready[p]) lower_ready = 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // Nothing lost, nothing made up, and a taken slot is not offered again
      assert (valid[watch] == parked);
      if (parked) assert (taken == u_pend.busy[watch] && held[watch] == request);
      if (pick_valid && pick == watch) assert (parked && !taken && pick_req == request);

      // A woken entry stays woken until it is picked
      if (was_ready && !touched) assert (u_pend.ready[watch]);

      // The pick is the lowest-indexed woken entry
      if (pick_valid && pick == watch) assert (!lower_ready);
      if (u_pend.ready[watch]) assert (pick_valid && pick <= watch);

      // Free count and the lowest free slot
      assert (free_count == empty);
      if (free_count != '0) assert (!valid[new_slot]);
      if (!valid[watch]) assert (new_slot <= watch);
    end
  end

endmodule
