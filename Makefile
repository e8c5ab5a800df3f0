# ============================================================================
# Makefile  Lint, test, elaboration, models and synthesis
# ============================================================================

BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc 2>/dev/null || echo 4)

RAM_MODELS = rtl/sim/fakeram7_256x256.sv rtl/sim/fakeram7_64x256.sv

include tools/tools.mk
-include model/model.mk

.PHONY: all lint test model-test elab synth model mutants clean

all: lint test elab

# ---- Lint ----------------------------------------------------------------------
# FM32 is the only shipped build in this release (the LP64 encoding is not built).
lint:
	$(VERILATOR) --lint-only -Wall -f rtl/hk.f $(RAM_MODELS) --top-module hk_top
	$(VERILATOR) --lint-only -Wall -f rtl/hk.f $(RAM_MODELS) -f rtl/chk.f --top-module hk_top
	$(SLANG) -q -f rtl/hk.f $(RAM_MODELS) -f rtl/chk.f --top hk_top

# ---- Tests -----------------------------------------------------------------------
# The reference model's self-test runs first, then the test list on both builds.
MODEL_SRC = dv/model/hk_model.c dv/model/hk_model_agent.c dv/model/hk_model_home.c

test: model-test
	ALT_SIM="$(ALT_SIM)" ALT_SIM_RAND="$(ALT_SIM_RAND)" VERILATOR="$(VERILATOR)" JOBS=$(JOBS) \
	  bash dv/run_tests.sh dv/tests.list $(BUILD)/test

model-test:
	mkdir -p $(BUILD)/model_test
	$(CC) -O1 -Wall -Werror -DHKM_NO_SVDPI -Idv/model -o $(BUILD)/model_test/hk_model_test \
	  $(MODEL_SRC) dv/model/hk_model_test.c
	$(BUILD)/model_test/hk_model_test > $(BUILD)/model_test/self_test.log 2>&1 || \
	  { tail -n 20 $(BUILD)/model_test/self_test.log; exit 1; }
	$(BUILD)/model_test/hk_model_test seeds=20 > $(BUILD)/model_test/sweep.log 2>&1 || \
	  { tail -n 20 $(BUILD)/model_test/sweep.log; exit 1; }
	tail -n 1 $(BUILD)/model_test/self_test.log $(BUILD)/model_test/sweep.log

# ---- Mutants --------------------------------------------------------------------
# Each row of dv/mutants/mutants.tsv is a deliberate test bug, applied to a copy.
mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --out $(BUILD)/mutants --parallel 4

# ---- Elaboration -----------------------------------------------------------------
elab:
	$(ELAB_CMD)

# ---- Synthesis of the full design --------------------------------------------------
synth:
	mkdir -p $(BUILD)/synth
	$(call SYNTH_RUN,$(BUILD)/synth) > $(BUILD)/synth/synth.log 2>&1 || \
	  { tail -n 20 $(BUILD)/synth/synth.log; exit 1; }
	grep -E "FLOW-04[0-2]" $(BUILD)/synth/synth.log

clean:
	rm -rf $(BUILD)
