# Age bound of sme_grant as the AES scheduler (5 requesters, age limit 48) and GHASH
# (4 requesters, age limit 32) use it
[tasks]
aes
ghash

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
aes: read_slang sme_grant.sv sme_grant_formal.sv --top sme_grant_formal -G REQUESTERS=5 -G AGE_LIMIT=48
ghash: read_slang sme_grant.sv sme_grant_formal.sv --top sme_grant_formal -G REQUESTERS=4 -G AGE_LIMIT=32
prep -top sme_grant_formal

[files]
../../../rtl/common/sme_grant.sv
sme_grant_formal.sv
