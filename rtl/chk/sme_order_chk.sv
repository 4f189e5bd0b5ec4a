// Reference queue of a valid/ready stage, shared by the FIFO and slice checkers
module sme_order_chk #(
    parameter int unsigned WIDTH = 8
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    in_valid,
    input  logic                    in_ready,
    input  logic        [WIDTH-1:0] in_data,
    input  logic                    out_valid,
    input  logic                    out_ready,
    input  logic        [WIDTH-1:0] out_data,
    output int unsigned             held
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic             push;
  logic             pop;
  logic [WIDTH-1:0] entries[$];
  logic [WIDTH-1:0] head;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_comb begin
    held = entries.size();
    head = (held != 0) ? entries[0] : '0;
  end

  // Entries inside
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries.delete();
    end else begin
      if (pop && held != 0) void'(entries.pop_front());
      if (push) entries.push_back(in_data);
    end
  end

  // Entries leave in order, each exactly once
  a_order :
  assert property (out_valid |-> out_data == head);

endmodule
