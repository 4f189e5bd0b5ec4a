# Age bound of sme_grant as the AES data group (5 requesters, age limit 48) and mask lane
# (4 requesters, age limit 48) use it
[tasks]
aes
mask

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
aes: read_slang sme_grant.sv sme_grant_formal.sv --top sme_grant_formal -G REQUESTERS=5 -G AGE_LIMIT=48
mask: read_slang sme_grant.sv sme_grant_formal.sv --top sme_grant_formal -G REQUESTERS=4 -G AGE_LIMIT=48
prep -top sme_grant_formal

[files]
../../../rtl/common/sme_grant.sv
sme_grant_formal.sv
