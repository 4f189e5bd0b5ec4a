// Assertions bound into sme_walk_evict
module sme_walk_evict_chk
  import sme_pkg::*;
  import sme_meta_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               aes_valid,
    input logic               aes_tag,
    input sme_level_t         ev_anchor,
    input sme_version_t       ev_av,
    input sme_version_t       ev_av_taken,
    input sme_page_t          ev_page,
    input logic               r_valid,
    input logic               hold_valid,
    input sme_level_t         hold_level,
    input logic         [2:0] hold_slot,
    input logic               give_valid,
    input sme_level_t         give_level,
    input logic         [2:0] give_slot,
    input logic         [7:0] mq_mask,
    input logic               w_valid,
    input sme_level_t         w_level,
    input logic               mq_pop,
    input logic               mq_newtag,
    input sme_level_t         mq_level
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Inputs of the registered check and tag versions hold still
  a_anchor_settled :
  assert property (aes_valid |-> $stable(ev_anchor));
  a_version_settled :
  assert property (aes_valid |-> ev_av == $past(
      ev_av
  ) && ev_av_taken == $past(
      ev_av_taken
  ) && ev_av_taken == $past(
      ev_av_taken, 2
  ));
  a_page_settled :
  assert property (aes_valid |-> $stable(ev_page));
  a_lines_settled :
  assert property (aes_valid |-> !$past(r_valid));

  // The own bump of a line is registered two clocks behind it, and a joiner's bump
  // lands a clock after it is given. A written or tagged line must have settled by then.
  logic       [2:0] fetched_last;
  logic       [1:0] page_moved_last;
  logic             joined_last;
  sme_level_t       joined_level_last;
  logic       [2:0] joined_slot_last;
  sme_page_t        page_last;
  always_ff @(posedge clk) begin
    fetched_last      <= {fetched_last[1:0], r_valid};
    page_last         <= ev_page;
    page_moved_last   <= {page_moved_last[0], page_last != ev_page};
    joined_last       <= give_valid;
    joined_level_last <= give_level;
    joined_slot_last  <= give_slot;
  end

  logic line_moved;
  logic write_moved;
  logic tag_moved;
  assign line_moved = fetched_last[1:0] != '0 || page_moved_last != '0 || page_last != ev_page;
  assign write_moved = line_moved || (joined_last && joined_level_last == w_level) ||
      (give_valid && give_level == w_level);
  assign tag_moved   = line_moved || (joined_last && joined_level_last == mq_level) ||
      (give_valid && give_level == mq_level);

  a_write_bump_settled :
  assert property (w_valid |-> !write_moved);
  a_tag_bump_settled :
  assert property (mq_pop && mq_newtag |-> !tag_moved);

  // Every join of a level is in its copy before the level is hashed for its tag
  a_tag_joins_applied :
  assert property (mq_pop && mq_newtag |-> mq_mask == '0);

  // Tag versions are taken from the own bumps a clock later still
  a_tag_lines_settled :
  assert property (aes_valid && aes_tag |-> fetched_last == '0 && !$past(r_valid, 4));

  // A joiner's bump is written a clock late and reads the line without it, so two in a
  // row never bump one slot, and a join never bumps the holder's own child
  a_join_slots_apart :
  assert property (give_valid && joined_last && give_level == joined_level_last |->
                   give_slot != joined_slot_last);
  a_join_not_own :
  assert property (hold_valid |-> hold_slot != sme_child_slot(ev_page, int'(hold_level) - 1));

endmodule

bind sme_walk_evict sme_walk_evict_chk u_walk_evict_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .aes_valid  (aes_valid),
    .aes_tag    (aes_id[6]),
    .ev_anchor  (ev_anchor),
    .ev_av      (ev_av),
    .ev_av_taken(ev_av_taken),
    .ev_page    (ev_page),
    .r_valid    (r_valid),
    .hold_valid (hold_valid),
    .hold_level (hold_level),
    .hold_slot  (hold_slot),
    .give_valid (give_valid),
    .give_level (give_level),
    .give_slot  (give_slot),
    .mq_mask    (ev_jmask[mq_level]),
    .w_valid    (w_valid),
    .w_level    (w_level),
    .mq_pop     (mq_pop),
    .mq_newtag  (mq_newtag),
    .mq_level   (mq_level)
);
