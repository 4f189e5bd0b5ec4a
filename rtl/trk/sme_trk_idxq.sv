// Queue of entry or slot indices, several pushes and pops per clock
module sme_trk_idxq #(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned PUSH = 1,
    parameter int unsigned POP = 1,
    parameter bit RESET_FULL = 1'b0,
    localparam int unsigned IDX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1),
    localparam int unsigned POPC_W = $clog2(POP + 1)
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic [  PUSH-1:0]            push_valid,
    input  logic [  PUSH-1:0][IDX_W-1:0] push_idx,
    input  logic [POPC_W-1:0]            pop_count,
    output logic [   POP-1:0][IDX_W-1:0] head,
    output logic [ CNT_W-1:0]            count
);

  logic [IDX_W-1:0] mem[DEPTH];
  logic [IDX_W-1:0] wr_ptr;
  logic [IDX_W-1:0] rd_ptr;
  logic [PUSH-1:0][IDX_W-1:0] push_addr;
  logic [CNT_W-1:0] push_count;

  function automatic logic [IDX_W-1:0] ring_add(logic [IDX_W-1:0] ptr, logic [IDX_W:0] step);
    logic [IDX_W:0] sum;
    sum = {1'b0, ptr} + step;
    if (sum >= (IDX_W + 1)'(DEPTH)) begin
      sum = sum - (IDX_W + 1)'(DEPTH);
    end
    return sum[IDX_W-1:0];
  endfunction

  // Pushes are packed in port order
  always_comb begin
    int unsigned offset;
    offset = 0;
    for (int k = 0; k < PUSH; k++) begin
      push_addr[k] = ring_add(wr_ptr, (IDX_W + 1)'(offset));
      if (push_valid[k]) begin
        offset = offset + 1;
      end
    end
    push_count = CNT_W'(offset);
  end

  always_comb begin
    for (int j = 0; j < POP; j++) begin
      head[j] = mem[ring_add(rd_ptr, (IDX_W+1)'(j))];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= RESET_FULL ? CNT_W'(DEPTH) : '0;
    end else begin
      wr_ptr <= ring_add(wr_ptr, (IDX_W + 1)'(push_count));
      rd_ptr <= ring_add(rd_ptr, (IDX_W + 1)'(pop_count));
      count  <= count + push_count - CNT_W'(pop_count);
    end
  end

  if (RESET_FULL) begin : g_reset_full
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < DEPTH; i++) begin
          mem[i] <= IDX_W'(i);
        end
      end else begin
        for (int k = 0; k < PUSH; k++) begin
          if (push_valid[k]) begin
            mem[push_addr[k]] <= push_idx[k];
          end
        end
      end
    end
  end else begin : g_reset_empty
    always_ff @(posedge clk) begin
      for (int k = 0; k < PUSH; k++) begin
        if (push_valid[k]) begin
          mem[push_addr[k]] <= push_idx[k];
        end
      end
    end
  end

endmodule
