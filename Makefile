# Sangamon-MEE build and check targets

SHELL    := /bin/bash
BUILD    ?= build
TOP      := sme_top
RTL_F    := rtl/sme.f
CHK_F    := rtl/chk/sme_chk.f
JOBS     ?= 2
export TMPDIR ?= /tmp

# Compiler cache for the testbench builds, where ccache is installed. A mutant's copy
# differs from the main build in one file, so most of its C++ is found in the cache.
export OBJCACHE ?= $(shell command -v ccache 2>/dev/null)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_NOHASHDIR := 1

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Shipped builds: default and the smallest corner of the range
CONFIGS := default min
PARAMS_default :=
PARAMS_min     := -GNUM_KEYS=16 -GNUM_TRK=32 -GMETA_KB=16

# Lint also covers the RAM wrapper's macro branch, on the testbench's macro models
LINT_CONFIGS := $(CONFIGS) macro
MACRO_MODELS := $(sort $(wildcard dv/tb/macros/*.sv))
VLINT_macro  := +define+SME_RAM_MACROS $(MACRO_MODELS)
SLANG_macro  := -D SME_RAM_MACROS $(MACRO_MODELS)

.PHONY: all lint format elab test coverage long unit model round synth synth_unit pnr gls mutants formal clean

all: lint elab test

lint: format $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(LINT_CONFIGS)))

format:
	@for file in $$(find rtl -name '*.sv' | sort); do verible-verilog-format --verify $$file >/dev/null || { echo "not formatted: $$file"; exit 1; }; done

$(BUILD)/lint/%.ok: $(RTL_F) $(CHK_F) FORCE
	@mkdir -p $(dir $@)
	$(VERILATOR) --lint-only -Wall -fno-dfg --top-module $(TOP) $(PARAMS_$*) rtl/sme.vlt $(VLINT_$*) -f $(RTL_F) -f $(CHK_F)
	$(SLANG) --quiet --top $(TOP) $(subst -G,-G ,$(PARAMS_$*)) $(SLANG_$*) -f $(RTL_F) -f $(CHK_F)
	@touch $@

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab/elab.ys

test:
	dv/run_all.sh $(BUILD)

# make test with coverage counters in every build, then the merged report and its checks
coverage:
	status=0; \
	COVERAGE=1 dv/run_all.sh $(BUILD) || status=1; \
	scripts/coverage.py $(BUILD) || status=1; \
	exit $$status

# Every seed of the integrity tests, the fault campaign's 20,000 faults included, and every
# g_size_region case, which make test leaves out (dv/run_all.sh gives what make test runs)
LONG_TESTS := d_gcm_build d_gcm_traffic d_gcm_poison d_gcm_rmw_fail d_gcm_key_update d_gcm_hammer \
  d_gcm_perf d_gcm_perf_placed e_attack_campaign e_node_poison e_mac_partial_writeback e_evict_parent_poison_once \
  e_evict_parent_tamper_once e_evict_parent_fail_twice e_rebuild_write_back_in_flight \
  e_rebuild_dirty_cache e_evict_node_behind_b e_reset_mid_walk e_reset_mid_build g_noisy_refusals \
  g_noisy_poison g_noisy_hammer g_noisy_reset_walk g_noisy_reset_rekey g_stat_rekey g_stat_zero g_size_region f_rekey_hammer_count \
  d_gcm_mode_switch d_gcm_lanes e_node_evict_under_walk \
  f_rekey_inflight f_rekey_read_burst f_rekey_ctr_miss f_rekey_two_keys f_rekey_flipped f_rekey_reset \
  f_rekey_key_update f_rekey_perf f_rekey_double f_rekey_mac_poison f_rekey_mac_poison_twice \
  e_fill_mac_retry e_fill_mac_merge e_fill_mac_poison e_fill_cold_pages e_evict_stuck_wait \
  e_fill_retry_relookup e_fill_list_fairness d_gcm_ctr_forward d_gcm_rmw_meta_fail e_evict_dirty_at_lookup \
  e_evict_under_demand_walk e_evict_victim_forward e_mac_read_behind_write e_mac_wait_cold_slots e_mac_wait_merge \
  f_rekey_meta_write_error f_rekey_taken_counter f_rekey_rmw_read_out f_rekey_write_error d_gcm_drop_under_reads f_rekey_slot_reserved \
  d_gcm_retry_failed_counter d_gcm_retry_failed_mac d_gcm_prefetch_last_page d_gcm_prefetch_tamper_ahead d_gcm_prefetch_overflow \
  d_gcm_prefetch_rebuild d_gcm_prefetch_stats d_gcm_meta_write_error d_gcm_prefetch_reset \
  d_gcm_meta_rderr d_gcm_meta_rderr_node d_gcm_meta_rderr_rekey
# The 16 GiB case runs again on the min build, because the eviction deadlock case of the
# design review (row 1) is to be run with the smallest cache. The eviction tests run only there,
# and d_gcm_perf runs there a second time for the 16 KiB cache's figures.
LONG_MIN_TESTS := g_size_region:3 d_gcm_perf:1 e_evict_siblings e_evict_concurrent e_evict_join_gap e_evict_join_offsets \
  e_evict_wb_bump e_evict_grandparent e_evict_demand_meets e_evict_slots_full e_fill_cold_pages
long:
	status=0; \
	dv/tb/run_tests.sh --build $(BUILD)/long --jobs $(JOBS) --timeout 7200 $(LONG_TESTS) || status=1; \
	dv/tb/run_tests.sh --config min --build $(BUILD)/long_min --jobs $(JOBS) --timeout 10800 $(LONG_MIN_TESTS) || status=1; \
	exit $$status

unit:
	dv/unit/aes/run.sh $(BUILD)/unit_aes
	dv/unit/ghash/run.sh $(BUILD)/unit_ghash
	dv/unit/rekey/run.sh $(BUILD)/unit_rekey

round:
	syn/round/run.sh $(BUILD)/round 1 4

# Every unit on its own, then sme_top on the joined netlists. SYNTH_JOBS sets the runs
# side by side, and SYNTH_PREBUILT names a folder whose unit netlists are taken as built.
SYNTH_JOBS ?=
SYNTH_PREBUILT ?=
SYNTH_SKIP ?=
synth:
	SYNTH_JOBS=$(SYNTH_JOBS) SYNTH_PREBUILT=$(SYNTH_PREBUILT) SYNTH_SKIP="$(SYNTH_SKIP)" syn/synth/run.sh $(BUILD)/synth

# One or more units of sme_top on their own, for example make synth_unit UNIT=sme_trk
UNIT ?= sme_trk
synth_unit:
	SYNTH_JOBS=$(SYNTH_JOBS) syn/synth/run.sh $(BUILD)/synth_unit $(UNIT)

# Layout of the blocks of syn/pnr/blocks.txt at the min build's sizes (not run by CI).
# PNR_JOBS blocks run side by side, by default as many as the cores and memory take.
# PNR_SYNTH_ONLY=1 stops each block after synthesis, for its cell count.
PNR_SYNTH_ONLY ?= 0
PNR_JOBS ?=
PNR_UNITS ?= $(shell awk '!/^\#/ && NF {print $$1}' syn/pnr/blocks.txt)
pnr:
	PNR_SYNTH_ONLY=$(PNR_SYNTH_ONLY) PNR_JOBS=$(PNR_JOBS) syn/pnr/run_all.sh $(BUILD)/pnr $(PNR_UNITS)

# Netlists against their RTL, from unknown flop state. sme_csr is checked on its routed
# netlist. sme_xts is checked on the netlist of its synthesis step
# (make pnr PNR_UNITS=sme_xts PNR_SYNTH_ONLY=1). GLS_SEED picks the traffic and the
# OpenSSL cases.
GLS_UNITS ?= sme_csr sme_xts
GLS_NETLIST_sme_csr = $(BUILD)/pnr/sme_csr/flow/results/asap7/sme_csr/base/6_final.v
GLS_NETLIST_sme_xts = $(BUILD)/pnr/sme_xts/sme_xts.v
gls:
	status=0; \
	for unit in $(GLS_UNITS); do \
	  case $$unit in \
	    sme_csr) netlist=$(GLS_NETLIST_sme_csr) ;; \
	    sme_xts) netlist=$(GLS_NETLIST_sme_xts) ;; \
	    *) echo "gls: FAIL: no netlist known for $$unit" >&2; status=1; continue ;; \
	  esac; \
	  dv/gls/run.sh $(BUILD)/gls $$unit $$netlist || status=1; \
	done; \
	exit $$status

model:
	dv/murphi/run.sh $(BUILD)/model

mutants:
	scripts/mutants.py run $(BUILD)/mutants

# SymbiYosys proofs of the unit harnesses in dv/formal/proofs, JOBS at a time
formal:
	dv/formal/proofs/run.py $(BUILD)/formal --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

FORCE:
