// Key material read port of the key table, data one cycle after the address
interface sme_keyrd_if;
  import sme_pkg::*;

  logic         valid;
  sme_keyid_t   keyid;
  logic         internal;
  sme_key_sel_e key_sel;
  sme_key_t     key;

  modport reader(output valid, output keyid, output internal, output key_sel, input key);
  modport owner(input valid, input keyid, input internal, input key_sel, output key);
endinterface
