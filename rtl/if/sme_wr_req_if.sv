// Write lines from the slave port to the tracker
interface sme_wr_req_if;
  import sme_pkg::*;

  logic        valid;
  logic        ready;
  sme_wr_req_t req;

  modport src(output valid, output req, input ready);
  modport dst(input valid, input req, output ready);
endinterface
