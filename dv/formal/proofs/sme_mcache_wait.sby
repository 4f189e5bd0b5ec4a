# Ownership, order and occupancy of the wait lists of a metadata bank, at 4 entries and 3 lists

[options]
mode prove
depth 6
timeout 300

[engines]
smtbmc yices

[script]
read_slang sme_mcache_wait.sv sme_mcache_wait_formal.sv --top sme_mcache_wait_formal -G ENTRY_W=2 -G LISTS=3 -G INFO_W=2
prep -top sme_mcache_wait_formal

# Memories become flops first, because yosys-smtbmc crashes while it prints the failed
# assertions of a counterexample through the tables' memories (seen with mutant row 41)
memory_map

[files]
../../../rtl/mcache/sme_mcache_wait.sv
sme_mcache_wait_formal.sv
