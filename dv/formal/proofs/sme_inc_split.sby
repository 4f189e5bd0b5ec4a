# The split increment of a page's major (58 bits) against a plain increment of the same
# value, for every value
[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang sme_inc_split.sv sme_inc_split_formal.sv --top sme_inc_split_formal -G WIDTH=58
prep -top sme_inc_split_formal

[files]
../../../rtl/common/sme_inc_split.sv
sme_inc_split_formal.sv
