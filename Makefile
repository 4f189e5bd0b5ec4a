# Sangamon-MEE build and check targets

SHELL    := /bin/bash
BUILD    ?= build
TOP      := sme_top
RTL_F    := rtl/sme.f
CHK_F    := rtl/chk/sme_chk.f
JOBS     ?= 2
export TMPDIR ?= /tmp

VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

# Shipped builds: default and the range corners
CONFIGS := default keys16 trk32
PARAMS_default :=
PARAMS_keys16  := -GNUM_KEYS=16
PARAMS_trk32   := -GNUM_TRK=32

.PHONY: all lint format elab test unit model round synth mutants clean

all: lint elab test

lint: format $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(CONFIGS)))

format:
	@for file in $$(find rtl -name '*.sv' | sort); do verible-verilog-format --verify $$file >/dev/null || { echo "not formatted: $$file"; exit 1; }; done

$(BUILD)/lint/%.ok: $(RTL_F) $(CHK_F) FORCE
	@mkdir -p $(dir $@)
	$(VERILATOR) --lint-only -Wall -fno-dfg --top-module $(TOP) $(PARAMS_$*) rtl/sme.vlt -f $(RTL_F) -f $(CHK_F)
	$(SLANG) --quiet --top $(TOP) $(subst -G,-G ,$(PARAMS_$*)) -f $(RTL_F) -f $(CHK_F)
	@touch $@

elab:
	@mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -s syn/elab/elab.ys

test:
	dv/run_all.sh $(BUILD)

unit:
	dv/unit/aes/run.sh $(BUILD)/unit_aes
	dv/unit/ghash/run.sh $(BUILD)/unit_ghash

round:
	syn/round/run.sh $(BUILD)/round 1 4

synth:
	syn/synth/run.sh $(BUILD)/synth

model:
	dv/murphi/run.sh $(BUILD)/model

mutants:
	scripts/mutants.py run $(BUILD)/mutants

clean:
	rm -rf $(BUILD)

FORCE:
