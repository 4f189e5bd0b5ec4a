// GHASH powers H to H^6 of one key, two cycles after the address
interface sme_hpow_if;
  import sme_pkg::*;

  logic                                    valid;
  sme_keyid_t                              keyid;
  logic                                    internal;
  logic       [SME_HPOW_N*SME_BLOCK_W-1:0] hpow;

  modport reader(output valid, output keyid, output internal, input hpow);
  modport owner(input valid, input keyid, input internal, output hpow);
endinterface
