// Idle error log source for a unit that is not wired in yet
module sme_log_idle (
    sme_log_if.src log
);
  import sme_pkg::*;

  assign log.valid     = 1'b0;
  assign log.log_class = SME_LOG_NONE;
  assign log.line      = '0;
  assign log.keyid     = '0;

endmodule
