// Idle reader of the GHASH powers until the hash unit is wired in
module sme_hpow_idle (
    sme_hpow_if.reader hpow
);

  assign hpow.valid    = 1'b0;
  assign hpow.keyid    = '0;
  assign hpow.internal = 1'b0;

endmodule
