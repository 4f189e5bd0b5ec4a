# Occupancy, order and stall hold of the slave port register slice

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang sme_axi_in_skid.sv sme_axi_in_skid_formal.sv --top sme_axi_in_skid_formal
prep -top sme_axi_in_skid_formal

[files]
../../../rtl/axi_in/sme_axi_in_skid.sv
sme_axi_in_skid_formal.sv
