// DRAM port of the metadata cache: MSHR fetches on AR, write-backs on W, and the
// routing of R and B back to their MSHR or write-back entry
module sme_mcache_dram
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    sme_dram_if.client dram,

    // MSHR fetches
    input  logic          [SME_MSHRS-1:0] mshr_alloc,
    input  sme_line_t                     mshr_line [SME_MSHRS],
    output logic                          ar_taken,
    output sme_mshr_idx_t                 ar_idx,
    output logic                          r_valid,
    output sme_mshr_idx_t                 r_idx,
    output sme_data_t                     r_data,
    output logic                          r_bad,
    output logic                          r_error,

    // Write-backs
    input  logic              send_valid,
    input  sme_wb_idx_t       send_pick,
    input  sme_line_t         wb_line   [SME_WB],
    input  sme_data_t         wb_data   [SME_WB],
    input  logic        [7:0] wb_mask   [SME_WB],
    output logic              send_take,
    output logic              b_valid,
    output sme_wb_idx_t       b_idx,
    output logic              b_error,

    output logic busy
);

  logic          ar_busy;
  sme_mshr_idx_t ar_cur;
  logic          ar_pick_valid;
  sme_mshr_idx_t ar_pick;
  logic          wr_busy;
  sme_wb_idx_t   wr_cur;

  always_comb begin
    ar_pick_valid = 1'b0;
    ar_pick = '0;
    for (int x = SME_MSHRS - 1; x >= 0; x--) begin
      if (mshr_alloc[x]) begin
        ar_pick_valid = 1'b1;
        ar_pick = sme_mshr_idx_t'(x);
      end
    end
  end

  // Requests, held until taken
  assign dram.ar_valid = ar_busy;
  assign dram.ar_idx = SME_DRAM_IDX_W'(ar_cur);
  assign dram.ar_line = mshr_line[ar_cur];
  assign ar_taken = ar_busy && dram.ar_ready;
  assign ar_idx = ar_cur;

  assign dram.w_valid = wr_busy;
  assign dram.w_idx = SME_DRAM_IDX_W'(wr_cur);
  assign dram.w_line = wb_line[wr_cur];
  always_comb begin
    dram.w_data = '0;
    for (int unsigned e = 0; e < SME_WB; e++) begin
      dram.w_data = dram.w_data | (wb_data[e] & {SME_DATA_W{wr_cur == sme_wb_idx_t'(e)}});
    end
  end
  assign dram.w_poison = 1'b0;
  always_comb begin
    for (int unsigned s = 0; s < SME_MAC_SLOTS; s++) begin
      dram.w_strb[8*s+:8] = {8{wb_mask[wr_cur][s]}};
    end
  end
  assign send_take = !wr_busy && send_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      ar_busy <= 1'b0;
      ar_cur  <= '0;
      wr_busy <= 1'b0;
      wr_cur  <= '0;
    end else begin
      if (!ar_busy) begin
        ar_busy <= ar_pick_valid;
        ar_cur  <= ar_pick;
      end else if (dram.ar_ready) begin
        ar_busy <= 1'b0;
      end
      if (!wr_busy) begin
        wr_busy <= send_valid;
        wr_cur  <= send_pick;
      end else if (dram.w_ready) begin
        wr_busy <= 1'b0;
      end
    end
  end

  // Responses
  assign r_valid = dram.r_valid;
  assign r_idx = sme_mshr_idx_t'(dram.r_idx);
  assign r_data = dram.r_data;
  assign r_bad = dram.r_poison || (dram.r_resp != SME_RESP_OKAY);

  // An error response is logged DRAM_RDERR only without poison. With both, it stays one
  // META_POISON entry.
  assign r_error = !dram.r_poison && (dram.r_resp != SME_RESP_OKAY);

  assign b_valid = dram.b_valid;
  assign b_idx = sme_wb_idx_t'(dram.b_idx);
  assign b_error = (dram.b_resp != SME_RESP_OKAY);

  assign busy = ar_busy || wr_busy;

endmodule
