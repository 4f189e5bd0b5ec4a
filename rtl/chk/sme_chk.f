rtl/chk/sme_aes_chk.sv
rtl/chk/sme_axi_in_chk.sv
rtl/chk/sme_axi_out_chk.sv
rtl/chk/sme_csr_chk.sv
rtl/chk/sme_ghash_chk.sv
rtl/chk/sme_keys_chk.sv
rtl/chk/sme_mcache_chk.sv
rtl/chk/sme_mcache_bankm_chk.sv
rtl/chk/sme_mcache_mshr_chk.sv
rtl/chk/sme_mcache_wb_chk.sv
rtl/chk/sme_trk_chk.sv
rtl/chk/sme_walk_chk.sv
rtl/chk/sme_walk_evict_chk.sv
rtl/chk/sme_xts_chk.sv
rtl/chk/sme_rekey_chk.sv
rtl/chk/sme_order_chk.sv
rtl/chk/sme_fifo_chk.sv
rtl/chk/sme_axi_in_skid_chk.sv
rtl/chk/sme_axi_in_split_chk.sv
rtl/chk/sme_grant_chk.sv
rtl/chk/sme_csr_log_chk.sv
rtl/chk/sme_mcache_wait_chk.sv
rtl/chk/sme_mcache_cov.sv
rtl/chk/sme_rekey_cov.sv
rtl/chk/sme_rekey_page_cov.sv
rtl/chk/sme_meta_trust_chk.sv
rtl/chk/sme_perf_mon.sv
rtl/chk/sme_mcache_pf_chk.sv
rtl/chk/sme_mcache_bankc_ans_chk.sv
