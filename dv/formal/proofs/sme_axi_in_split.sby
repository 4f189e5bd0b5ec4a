# Line count and line addresses of INCR and WRAP bursts in the slave port split

[options]
mode prove
depth 16
timeout 300

[engines]
smtbmc yices

[script]
read_slang sme_pkg.sv sme_axi_in_pkg.sv sme_axi_in_split.sv sme_axi_in_split_formal.sv --top sme_axi_in_split_formal
prep -top sme_axi_in_split_formal

[files]
../../../rtl/pkg/sme_pkg.sv
../../../rtl/axi_in/sme_axi_in_pkg.sv
../../../rtl/axi_in/sme_axi_in_split.sv
sme_axi_in_split_formal.sv
