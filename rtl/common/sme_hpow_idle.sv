// Idle reader of the GHASH powers until the hash unit is wired in
module sme_hpow_idle (
    sme_hpow_if.reader hpow
);

  logic unused_powers;

  assign hpow.valid    = 1'b0;
  assign hpow.keyid    = '0;
  assign hpow.internal = 1'b0;

  // Nothing reads the powers yet
  /* verilator lint_off UNUSEDSIGNAL */
  assign unused_powers = ^hpow.hpow;
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
