// Types shared by the slave port's submodules
package sme_axi_in_pkg;
  import sme_pkg::*;

  // A WRAP burst has at most 16 beats, so it wraps within the low four line-address bits
  localparam int unsigned SME_WRAP_W = 4;

  typedef logic [SME_WRAP_W-1:0] sme_wrap_t;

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

endpackage
