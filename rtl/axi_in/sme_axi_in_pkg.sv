// Types shared by the slave port's submodules
package sme_axi_in_pkg;
  import sme_pkg::*;

  // A WRAP burst has at most 16 beats, so it wraps within the low four line-address bits
  localparam int unsigned SME_WRAP_W = 4;

  typedef logic [SME_WRAP_W-1:0] sme_wrap_t;

  // AR count modulo 16. A write and a read that are both still here are never more than
  // three ARs apart, so the difference of two counts is never ambiguous.
  localparam int unsigned SME_AR_SEQ_W = 4;

  typedef logic [SME_AR_SEQ_W-1:0] sme_ar_seq_t;

  // Burst as taken at the address handshake, with the checks that need cfg
  typedef struct packed {
    sme_axi_id_t          id;
    sme_line_t            line;
    logic [SME_LEN_W-1:0] len;
    sme_wrap_t            wrap_mask;
    sme_keyid_t           keyid;
    logic                 shape_bad;
    sme_area_e            area;
    logic                 lockdown;
  } sme_axi_in_addr_t;

  // Burst after the mode lookup, ready to be cut into lines
  typedef struct packed {
    sme_axi_id_t          id;
    sme_line_t            line;
    logic [SME_LEN_W-1:0] len;
    sme_wrap_t            wrap_mask;
    sme_keyid_t           keyid;
    sme_mode_e            mode;
    logic                 reject;
  } sme_axi_in_burst_t;

  // Write line with the number of ARs accepted before its W beat
  typedef struct packed {
    sme_wr_req_t line;
    sme_ar_seq_t ar_seq;
  } sme_axi_in_w_t;

  typedef struct packed {
    sme_axi_id_t id;
    sme_data_t   data;
    sme_resp_e   resp;
    logic        last;
    logic        poison;
  } sme_axi_in_r_t;

  typedef struct packed {
    sme_axi_id_t id;
    sme_resp_e   resp;
  } sme_axi_in_b_t;

  // Next line of a burst. A WRAP burst counts only the bits under its mask, anything
  // else counts up.
  function automatic sme_line_t sme_axi_in_next_line(sme_line_t line, sme_wrap_t wrap_mask);
    sme_wrap_t low;
    low = line[SME_WRAP_W-1:0] + 1'b1;
    if (wrap_mask == '0) begin
      return line + 1'b1;
    end
    return {line[SME_LINE_W-1:SME_WRAP_W], (line[SME_WRAP_W-1:0] & ~wrap_mask) | (low & wrap_mask)};
  endfunction

  // True when count a is not later than count b
  function automatic logic sme_axi_in_seq_not_after(sme_ar_seq_t a, sme_ar_seq_t b);
    sme_ar_seq_t distance;
    distance = b - a;
    return !distance[SME_AR_SEQ_W-1];
  endfunction

endpackage
