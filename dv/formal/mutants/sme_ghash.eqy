# sme_ghash against a mutated copy: gold/ is the project, gate/ the copy
[gold]
read_slang gold/rtl/pkg/sme_pkg.sv gold/rtl/if/sme_hpow_if.sv gold/rtl/if/sme_ghash_if.sv gold/rtl/ghash/sme_ghash_mul.sv gold/rtl/ghash/sme_ghash.sv gold/dv/unit/ghash/sme_ghash_tb.sv --top sme_ghash_tb --blackboxed-module sme_ghash_mul
prep -top sme_ghash_tb

[gate]
read_slang gate/rtl/pkg/sme_pkg.sv gate/rtl/if/sme_hpow_if.sv gate/rtl/if/sme_ghash_if.sv gate/rtl/ghash/sme_ghash_mul.sv gate/rtl/ghash/sme_ghash.sv gate/dv/unit/ghash/sme_ghash_tb.sv --top sme_ghash_tb --blackboxed-module sme_ghash_mul
prep -top sme_ghash_tb

# Registers and the six multipliers become ports matched by name
#
# The multipliers are boxed because their file is never mutated, and their XOR trees
# would otherwise dominate the run. With every flop cut, the check is combinational.
[script]
memory
opt_clean
expose -evert-dff
expose -evert

# One miter, because a partition per bit costs a solver start each
[partition *]
merge *

[strategy comb]
use sby
engine smtbmc yices
xprop off
depth 1
timeout 300
