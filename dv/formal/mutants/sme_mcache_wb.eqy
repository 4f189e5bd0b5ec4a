# sme_mcache_wb against a mutated copy: gold/ is the project, gate/ the copy
[gold]
read_slang gold/rtl/pkg/sme_pkg.sv gold/rtl/mcache/sme_meta_pkg.sv gold/rtl/mcache/sme_mcache_wb.sv --top sme_mcache_wb
prep -top sme_mcache_wb

[gate]
read_slang gate/rtl/pkg/sme_pkg.sv gate/rtl/mcache/sme_meta_pkg.sv gate/rtl/mcache/sme_mcache_wb.sv --top sme_mcache_wb
prep -top sme_mcache_wb

# Registers become ports matched by name
#
# Without the cut, the eight 512-bit data entries form one sequential partition each,
# and their induction did not finish in two minutes.
[script]
memory
opt_clean
expose -evert-dff

# One miter, because a partition per bit costs a solver start each
[partition *]
merge *

[strategy comb]
use sby
engine smtbmc yices
xprop off
depth 1
timeout 300
