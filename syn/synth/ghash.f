rtl/pkg/sme_pkg.sv
rtl/if/sme_hpow_if.sv
rtl/if/sme_ghash_if.sv
rtl/ghash/sme_ghash_mul.sv
rtl/ghash/sme_ghash.sv
dv/unit/ghash/sme_ghash_tb.sv
