// Requests of one bank that wait for an MSHR, a write-back or any progress, and the
// pick of the oldest-indexed one that may look up again
module sme_mcache_pend
  import sme_pkg::*;
  import sme_meta_pkg::*;
#(
    parameter int unsigned REQ_W      = 64,
    // A failed MSHR fails waiting writes too (bank C), or only reads (bank M)
    parameter bit          FAIL_WRITE = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Wake-up sources
    input logic [SME_MSHRS-1:0] mshr_free,
    input logic [SME_MSHRS-1:0] mshr_failed,
    input logic [   SME_WB-1:0] wb_free,
    input logic                 progress,

    // Pick for the next lookup
    output logic                  pick_valid,
    output logic [SME_PEND_W-1:0] pick,
    output logic [     REQ_W-1:0] pick_req,
    output logic                  pick_fail,
    input  logic                  pick_take,
    output logic [  SME_PEND_W:0] free_count,
    output logic [SME_PEND_W-1:0] new_slot,

    // Writes from the lookup
    input logic                           write,
    input logic          [SME_PEND_W-1:0] write_slot,
    input logic          [     REQ_W-1:0] write_req,
    input sme_wait_e                      write_kind,
    input sme_mshr_idx_t                  write_idx,
    input logic                           write_go,
    input logic                           free,
    input logic          [SME_PEND_W-1:0] free_slot,

    output logic [SME_PEND-1:0] valid,
    output logic [   REQ_W-1:0] held [SME_PEND]
);

  logic          [SME_PEND-1:0] busy;
  logic          [SME_PEND-1:0] go;
  logic          [SME_PEND-1:0] fail;
  logic          [   REQ_W-1:0] req   [SME_PEND];
  sme_wait_e                    kind  [SME_PEND];
  sme_mshr_idx_t                idx   [SME_PEND];
  logic          [SME_PEND-1:0] ready;

  // Ready entries, free count and the lowest free entry
  always_comb begin
    free_count = '0;
    new_slot   = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      ready[p]   = valid[p] && !busy[p] && (go[p] || fail[p]);
      free_count = free_count + (SME_PEND_W + 1)'(!valid[p]);
      if (!valid[p]) new_slot = SME_PEND_W'(p);
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int p = SME_PEND - 1; p >= 0; p--) begin
      if (ready[p]) begin
        pick_valid = 1'b1;
        pick = SME_PEND_W'(p);
      end
    end
  end

  assign pick_req  = req[pick];
  assign held      = req;
  assign pick_fail = fail[pick];

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      valid <= '0;
      busy  <= '0;
      go    <= '0;
      fail  <= '0;
    end else begin
      for (int unsigned p = 0; p < SME_PEND; p++) begin
        if (valid[p] && !busy[p] && !go[p] && !fail[p]) begin
          case (kind[p])
            SME_WAIT_MSHR: begin
              if (mshr_failed[idx[p]]) fail[p] <= FAIL_WRITE || !req[p][REQ_W-1];
              else if (mshr_free[idx[p]]) go[p] <= 1'b1;
            end
            SME_WAIT_WB: begin
              if (wb_free[SME_WB_W'(idx[p])]) go[p] <= 1'b1;
            end
            SME_WAIT_PEND: begin
              if (!valid[SME_PEND_W'(idx[p])]) go[p] <= 1'b1;
            end
            default: begin
              if (progress) go[p] <= 1'b1;
            end
          endcase
        end
      end
      if (pick_take) begin
        busy[pick] <= 1'b1;
        if (fail[pick]) valid[pick] <= 1'b0;
      end
      if (write) begin
        valid[write_slot] <= 1'b1;
        busy[write_slot]  <= 1'b0;
        go[write_slot]    <= write_go;
        fail[write_slot]  <= 1'b0;
      end
      if (free) valid[free_slot] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (write) begin
      req[write_slot]  <= write_req;
      kind[write_slot] <= write_kind;
      idx[write_slot]  <= write_idx;
    end
  end

endmodule
