// Cover points of the rekey unit: builds and re-encryptions caught by a reset
module sme_rekey_cov (
    input logic clk,
    input logic rst_n,
    input logic building,
    input logic page_active
);

  logic build_before_reset;
  logic page_before_reset;

  // Sampled every clock, so no reset is needed
  always_ff @(posedge clk) begin
    build_before_reset <= rst_n && building;
    page_before_reset  <= rst_n && page_active;
  end

  c_reset_build :
  cover property (@(posedge clk) build_before_reset && !rst_n);
  c_reset_page :
  cover property (@(posedge clk) page_before_reset && !rst_n);

endmodule

bind sme_rekey sme_rekey_cov u_rekey_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .building   (!build_idle),
    .page_active(page_active)
);
