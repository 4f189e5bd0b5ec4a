rtl/pkg/sme_pkg.sv
rtl/mcache/sme_meta_pkg.sv
rtl/mcache/sme_mcache_bankc_pkg.sv
rtl/axi_in/sme_axi_in_pkg.sv
rtl/trk/sme_trk_pkg.sv
rtl/if/sme_run_if.sv
rtl/if/sme_cfg_if.sv
rtl/if/sme_keyctl_if.sv
rtl/if/sme_rd_req_if.sv
rtl/if/sme_wr_req_if.sv
rtl/if/sme_rsp_if.sv
rtl/if/sme_xts_if.sv
rtl/if/sme_dram_if.sv
rtl/if/sme_keyrd_if.sv
rtl/if/sme_hpow_if.sv
rtl/if/sme_aes_if.sv
rtl/if/sme_ghash_if.sv
rtl/if/sme_log_if.sv
rtl/if/sme_meta_if.sv
rtl/if/sme_keyst_if.sv
rtl/if/sme_build_if.sv
rtl/if/sme_inval_if.sv
rtl/if/sme_walk_if.sv
rtl/if/sme_stat_if.sv
rtl/if/sme_rekey_if.sv
rtl/common/sme_ram_1r1w.sv
rtl/common/sme_fifo.sv
rtl/common/sme_skid.sv
rtl/common/sme_aes_sbox.sv
rtl/common/sme_grant.sv
rtl/common/sme_inc_split.sv
rtl/axi_in/sme_axi_in_skid.sv
rtl/axi_in/sme_axi_in_areg.sv
rtl/axi_in/sme_axi_in_decode.sv
rtl/axi_in/sme_axi_in_check.sv
rtl/axi_in/sme_axi_in_split.sv
rtl/axi_in/sme_axi_in.sv
rtl/trk/sme_trk_idxq.sv
rtl/trk/sme_trk_lineq.sv
rtl/trk/sme_trk_lineq2.sv
rtl/trk/sme_trk_slots.sv
rtl/trk/sme_trk_pick_first.sv
rtl/trk/sme_trk_pick_second.sv
rtl/trk/sme_trk_pick.sv
rtl/trk/sme_trk_pick_dual.sv
rtl/trk/sme_trk_link.sv
rtl/trk/sme_trk_pwt.sv
rtl/trk/sme_trk_bq.sv
rtl/trk/sme_trk_ent.sv
rtl/trk/sme_trk_gcm.sv
rtl/trk/sme_trk_rdp.sv
rtl/trk/sme_trk_wrp.sv
rtl/trk/sme_trk_log.sv
rtl/trk/sme_trk_hold.sv
rtl/trk/sme_trk.sv
rtl/keys/sme_keys_expand.sv
rtl/keys/sme_keys_gfmul.sv
rtl/keys/sme_keys_rdport.sv
rtl/keys/sme_keys.sv
rtl/aes/sme_aes_select_copy.sv
rtl/aes/sme_aes_round.sv
rtl/aes/sme_aes_lane.sv
rtl/aes/sme_aes_sched.sv
rtl/aes/sme_aes.sv
rtl/xts/sme_xts.sv
rtl/ghash/sme_ghash_mul.sv
rtl/ghash/sme_ghash.sv
rtl/mcache/sme_mcache_lines.sv
rtl/mcache/sme_mcache_mshr.sv
rtl/mcache/sme_mcache_wb.sv
rtl/mcache/sme_mcache_dram.sv
rtl/mcache/sme_mcache_wait.sv
rtl/mcache/sme_mcache_bankc_ans.sv
rtl/mcache/sme_mcache_bankc_tags.sv
rtl/mcache/sme_mcache_bankc_lookup.sv
rtl/mcache/sme_mcache_bankc_decide.sv
rtl/mcache/sme_mcache_bankc_search.sv
rtl/mcache/sme_mcache_bankc_pf.sv
rtl/mcache/sme_mcache_bankc_data.sv
rtl/mcache/sme_mcache_bankc.sv
rtl/mcache/sme_mcache_bankm_ans.sv
rtl/mcache/sme_mcache_bankm.sv
rtl/mcache/sme_mcache.sv
rtl/mcache/sme_mcache_port.sv
rtl/walk/sme_walk_top.sv
rtl/walk/sme_walk_log.sv
rtl/walk/sme_walk_demand.sv
rtl/walk/sme_walk_evict.sv
rtl/walk/sme_walk.sv
rtl/axi_out/sme_axi_out_arb.sv
rtl/axi_out/sme_axi_out.sv
rtl/rekey/sme_rekey_wr.sv
rtl/rekey/sme_rekey_page.sv
rtl/rekey/sme_rekey.sv
rtl/csr/sme_csr_log.sv
rtl/csr/sme_csr_stat.sv
rtl/csr/sme_csr.sv
rtl/top/sme_top.sv
