// Error log entries into the registers; the registers take one per cycle per source
interface sme_log_if;
  import sme_pkg::*;

  logic           valid;
  sme_log_class_e log_class;
  sme_line_t      line;
  sme_keyid_t     keyid;

  modport src(output valid, output log_class, output line, output keyid);
  modport dst(input valid, input log_class, input line, input keyid);
endinterface
