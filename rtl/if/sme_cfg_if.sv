// Region configuration from the registers
interface sme_cfg_if;
  import sme_pkg::*;

  sme_cfg_t cfg;

  modport src(output cfg);
  modport dst(input cfg);
endinterface
