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
    input logic         r_valid,
    input logic         hold_valid,
    input sme_level_t   hold_level,
    input logic         w_valid,
    input sme_level_t   w_level,
    input logic         mq_pop,
    input logic         mq_newtag,
    input sme_level_t   mq_level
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

  // The registered own bump is one clock behind its line, so a written or tagged line
  // must not have changed in the clock before
  logic       joined_last;
  sme_level_t joined_level_last;
  logic       fetched_last;
  sme_page_t  page_last;
  always_ff @(posedge clk) begin
    joined_last       <= hold_valid;
    joined_level_last <= hold_level;
    fetched_last      <= r_valid;
    page_last         <= ev_page;
  end

  logic write_moved;
  logic tag_moved;
  assign write_moved = fetched_last || page_last != ev_page ||
      (joined_last && joined_level_last == w_level);
  assign tag_moved = fetched_last || page_last != ev_page ||
      (joined_last && joined_level_last == mq_level);

  a_write_bump_settled :
  assert property (w_valid |-> !write_moved);
  a_tag_bump_settled :
  assert property (mq_pop && mq_newtag |-> !tag_moved);

endmodule

bind sme_walk_evict sme_walk_evict_chk u_walk_evict_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .aes_valid (aes_valid),
    .ev_anchor (ev_anchor),
    .ev_av     (ev_av),
    .ev_page   (ev_page),
    .r_valid   (r_valid),
    .hold_valid(hold_valid),
    .hold_level(hold_level),
    .w_valid   (w_valid),
    .w_level   (w_level),
    .mq_pop    (mq_pop),
    .mq_newtag (mq_newtag),
    .mq_level  (mq_level)
);
