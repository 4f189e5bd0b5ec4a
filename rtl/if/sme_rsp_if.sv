// Responses from the tracker back to the slave port
interface sme_rsp_if;
  import sme_pkg::*;

  // R, one beat per line
  logic        r_valid;
  logic        r_ready;
  sme_axi_id_t r_id;
  sme_data_t   r_data;
  sme_resp_e   r_resp;
  logic        r_last;
  logic        r_poison;

  // B, one per burst
  logic        b_valid;
  logic        b_ready;
  sme_axi_id_t b_id;
  sme_resp_e   b_resp;

  modport src(
      output r_valid,
      output r_id,
      output r_data,
      output r_resp,
      output r_last,
      output r_poison,
      input r_ready,
      output b_valid,
      output b_id,
      output b_resp,
      input b_ready
  );
  modport dst(
      input r_valid,
      input r_id,
      input r_data,
      input r_resp,
      input r_last,
      input r_poison,
      output r_ready,
      input b_valid,
      input b_id,
      input b_resp,
      output b_ready
  );
endinterface
