# Occupancy and order of sme_fifo at the depths the design uses (2, 3 and 32) and at 4
[tasks]
d2
d3
d4
d32

[options]
mode prove
timeout 300
d32: depth 4

[engines]
~d32: abc pdr
d32: smtbmc yices

[script]
d2: read_slang sme_fifo.sv sme_fifo_formal.sv --top sme_fifo_formal -G DEPTH=2
d3: read_slang sme_fifo.sv sme_fifo_formal.sv --top sme_fifo_formal -G DEPTH=3
d4: read_slang sme_fifo.sv sme_fifo_formal.sv --top sme_fifo_formal -G DEPTH=4
d32: read_slang sme_fifo.sv sme_fifo_formal.sv --top sme_fifo_formal -G DEPTH=32
prep -top sme_fifo_formal

# A three-entry memory crashes the conversion of a pdr counterexample to a witness (seen
# with the deliberate test bug of d3), so memories become flops first
memory_map

[files]
../../../rtl/common/sme_fifo.sv
sme_fifo_formal.sv
