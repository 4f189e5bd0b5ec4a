rtl/pkg/sme_pkg.sv
rtl/if/sme_keyrd_if.sv
rtl/if/sme_aes_if.sv
rtl/common/sme_aes_sbox.sv
rtl/aes/sme_aes_select_copy.sv
rtl/aes/sme_aes_round.sv
rtl/aes/sme_aes_lane.sv
rtl/common/sme_grant.sv
rtl/aes/sme_aes_sched.sv
rtl/aes/sme_aes.sv
rtl/chk/sme_aes_chk.sv
rtl/chk/sme_grant_chk.sv
dv/unit/aes/sme_aes_tb.sv
