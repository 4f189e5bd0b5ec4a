// Assertions bound into sme_walk_evict
module sme_walk_evict_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         aes_valid,
    input sme_level_t   ev_anchor,
    input sme_version_t ev_av,
    input sme_page_t    ev_page,
    input logic         r_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs of the registered check and tag versions hold still
  a_anchor_settled :
  assert property (aes_valid |-> $stable(ev_anchor));
  a_version_settled :
  assert property (aes_valid |-> ev_av == $past(ev_av) && ev_av == $past(ev_av, 2));
  a_page_settled :
  assert property (aes_valid |-> $stable(ev_page));
  a_lines_settled :
  assert property (aes_valid |-> !$past(r_valid));

endmodule

bind sme_walk_evict sme_walk_evict_chk u_walk_evict_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .aes_valid(aes_valid),
    .ev_anchor(ev_anchor),
    .ev_av    (ev_av),
    .ev_page  (ev_page),
    .r_valid  (r_valid)
);
