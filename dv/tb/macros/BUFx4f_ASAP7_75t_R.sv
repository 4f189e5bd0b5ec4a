// ASAP7 buffer cell for the testbench
module BUFx4f_ASAP7_75t_R (
    input  logic A,
    output logic Y
);

  assign Y = A;

endmodule
