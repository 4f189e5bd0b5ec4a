// One client's DRAM accesses through the master port
interface sme_dram_if;
  import sme_pkg::*;

  // Read address
  logic          ar_valid;
  logic          ar_ready;
  sme_dram_idx_t ar_idx;
  sme_line_t     ar_line;

  // Write address and data, one line
  logic          w_valid;
  logic          w_ready;
  sme_dram_idx_t w_idx;
  sme_line_t     w_line;
  sme_data_t     w_data;
  sme_strb_t     w_strb;
  logic          w_poison;

  // Read data, always accepted
  logic          r_valid;
  sme_dram_idx_t r_idx;
  sme_data_t     r_data;
  sme_resp_e     r_resp;
  logic          r_poison;

  // Write response, always accepted
  logic          b_valid;
  sme_dram_idx_t b_idx;
  sme_resp_e     b_resp;

  modport client(
      output ar_valid,
      output ar_idx,
      output ar_line,
      input ar_ready,
      output w_valid,
      output w_idx,
      output w_line,
      output w_data,
      output w_strb,
      output w_poison,
      input w_ready,
      input r_valid,
      input r_idx,
      input r_data,
      input r_resp,
      input r_poison,
      input b_valid,
      input b_idx,
      input b_resp
  );
  modport port(
      input ar_valid,
      input ar_idx,
      input ar_line,
      output ar_ready,
      input w_valid,
      input w_idx,
      input w_line,
      input w_data,
      input w_strb,
      input w_poison,
      output w_ready,
      output r_valid,
      output r_idx,
      output r_data,
      output r_resp,
      output r_poison,
      output b_valid,
      output b_idx,
      output b_resp
  );
endinterface
