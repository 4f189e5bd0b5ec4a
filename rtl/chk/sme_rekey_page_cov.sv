// Cover points of a page re-encryption, one per kind of line
module sme_rekey_page_cov (
    input logic clk,
    input logic rst_n,
    input logic line_reenc,
    input logic line_fresh,
    input logic line_bad_tag,
    input logic line_bad_counter,
    input logic line_bad_key,
    input logic line_poison,
    input logic line_rderr,
    input logic line_no_slot,
    input logic line_mismatch,
    input logic line_overflowing
);

  default clocking @(posedge clk);
  endclocking

  c_reenc :
  cover property (disable iff (!rst_n) line_reenc);
  c_fresh :
  cover property (disable iff (!rst_n) line_fresh);
  c_bad_tag :
  cover property (disable iff (!rst_n) line_bad_tag);
  c_bad_counter :
  cover property (disable iff (!rst_n) line_bad_counter);
  c_bad_key :
  cover property (disable iff (!rst_n) line_bad_key);
  c_poison :
  cover property (disable iff (!rst_n) line_poison);
  c_rderr :
  cover property (disable iff (!rst_n) line_rderr);
  c_no_slot :
  cover property (disable iff (!rst_n) line_no_slot);
  c_mismatch :
  cover property (disable iff (!rst_n) line_mismatch);
  c_overflowing :
  cover property (disable iff (!rst_n) line_overflowing);

endmodule

// The kind is taken as the line enters the ring, the mismatch as its write leaves it
bind sme_rekey_page sme_rekey_page_cov u_rekey_page_cov (
    .clk(clk),
    .rst_n(rst_n),
    .line_reenc(seq_load && seq_kind == LINE_REENC),
    .line_fresh(seq_load && seq_kind == LINE_FRESH),
    .line_bad_tag(seq_load && seq_kind == LINE_BAD_TAG && !ctr_fail_q),
    .line_bad_counter(seq_load && seq_kind == LINE_BAD_TAG && ctr_fail_q),
    .line_bad_key(seq_load && seq_kind == LINE_BAD_KEY),
    .line_poison(seq_load && seq_kind == LINE_POISON),
    .line_rderr(seq_load && seq_kind == LINE_RDERR),
    .line_no_slot(seq_load && seq_kind == LINE_NO_SLOT),
    .line_mismatch(wr_valid && ring_kind[write_ptr_q] == LINE_REENC && !ring_match[write_ptr_q]),
    .line_overflowing(state == PAGE_LINES && seq_ptr_q != PTR_W'(LINES) &&
                      seq_ptr_q[LINE_IDX_W-1:0] == ovf_line_q)
);
