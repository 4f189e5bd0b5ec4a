// One copy of a lane stage's encrypt or decrypt select
//
// Each copy is a module of its own, kept whole through synthesis. Yosys merges
// flops that share their input, and that would fold the copies back into one
// flop with the whole stage as its load.
(* keep_hierarchy *)
module sme_aes_select_copy (
    input  logic clk,
    input  logic in_decrypt,
    output logic out_decrypt
);

  always_ff @(posedge clk) begin
    out_decrypt <= in_decrypt;
  end

endmodule
