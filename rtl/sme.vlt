`verilator_config
// One copy of the S-box and round code instead of 1232 flattened S-boxes, to keep builds short
no_inline -module "sme_aes_sbox"
no_inline -module "sme_aes_round"
