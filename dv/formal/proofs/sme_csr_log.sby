# Error log accounting and order: entries waiting, popped and lost against the pushes

[options]
mode prove
depth 8
timeout 300

[engines]
smtbmc yices

[script]
read_slang sme_pkg.sv sme_log_if.sv sme_csr_log.sv sme_csr_log_formal.sv --top sme_csr_log_formal
prep -top sme_csr_log_formal

[files]
../../../rtl/pkg/sme_pkg.sv
../../../rtl/if/sme_log_if.sv
../../../rtl/csr/sme_csr_log.sv
sme_csr_log_formal.sv
