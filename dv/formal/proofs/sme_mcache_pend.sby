# Ownership, wake-up and pick order of the metadata pending table, as banks C and M use it

[tasks]
bank_c
bank_m

[options]
mode prove
depth 16
timeout 300

[engines]
smtbmc yices

[script]
bank_c: read_slang sme_pkg.sv sme_meta_pkg.sv sme_mcache_pend.sv sme_mcache_pend_formal.sv --top sme_mcache_pend_formal -G FAIL_WRITE=1
bank_m: read_slang sme_pkg.sv sme_meta_pkg.sv sme_mcache_pend.sv sme_mcache_pend_formal.sv --top sme_mcache_pend_formal -G FAIL_WRITE=0
prep -top sme_mcache_pend_formal

[files]
../../../rtl/pkg/sme_pkg.sv
../../../rtl/mcache/sme_meta_pkg.sv
../../../rtl/mcache/sme_mcache_pend.sv
sme_mcache_pend_formal.sv
