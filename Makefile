# ============================================================================
# Makefile  Lint, test, elaboration, models and synthesis
# ============================================================================

BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
JOBS       ?= $(shell nproc 2>/dev/null || echo 4)

RAM_MODELS = rtl/sim/fakeram7_256x256.sv rtl/sim/fakeram7_64x256.sv

# Both variants are shipped, each selected by the macros it defines.
VARIANTS     = fm32 lp64
DEFINES_fm32 =
DEFINES_lp64 = HK_LP64

include tools/tools.mk
-include model/model.mk

PHONY_VARIANTS = $(addprefix lint-,$(VARIANTS)) $(addprefix elab-,$(VARIANTS)) \
                 $(addprefix synth-,$(VARIANTS)) $(addprefix pnr-,$(VARIANTS)) \
                 $(addprefix equiv-,$(VARIANTS)) $(addprefix gl-,$(VARIANTS)) \
                 $(addprefix gl-routed-reset-,$(VARIANTS)) $(addprefix gl-routed-smoke-,$(VARIANTS))

SBY ?= sby

.PHONY: all lint test model-test coverage elab synth pnr equiv gl model mutants mutant-equiv mutant-prove io_throughput formal clean $(PHONY_VARIANTS)

all: lint test elab

# ---- Lint ----------------------------------------------------------------------
lint: $(addprefix lint-,$(VARIANTS))

$(addprefix lint-,$(VARIANTS)): lint-%:
	$(VERILATOR) --lint-only -Wall $(foreach d,$(DEFINES_$*),+define+$(d)) \
	  -f rtl/hk.f $(RAM_MODELS) --top-module hk_top
	$(VERILATOR) --lint-only -Wall $(foreach d,$(DEFINES_$*),+define+$(d)) \
	  -f rtl/hk.f $(RAM_MODELS) -f rtl/chk.f --top-module hk_top
	$(SLANG) -q $(foreach d,$(DEFINES_$*),+define+$(d)) \
	  -f rtl/hk.f $(RAM_MODELS) -f rtl/chk.f --top hk_top

# ---- Tests -----------------------------------------------------------------------
# The reference model's self-test runs first, then the test list on both builds.
# The Verilator builds count coverage, and every run leaves its data for
# make coverage. The stamp marks a complete passing run.
MODEL_SRC = dv/model/hk_model.c dv/model/hk_model_agent.c dv/model/hk_model_home.c \
            dv/model/hk_model_io.c dv/model/hk_model_maint.c dv/model/hk_model_stash.c

test: model-test
	rm -f $(BUILD)/test/coverage.stamp
	COVERAGE=1 ALT_SIM="$(ALT_SIM)" ALT_SIM_RAND="$(ALT_SIM_RAND)" VERILATOR="$(VERILATOR)" \
	  JOBS=$(JOBS) bash dv/run_tests.sh dv/tests.list $(BUILD)/test
	touch $(BUILD)/test/coverage.stamp

model-test:
	mkdir -p $(BUILD)/model_test
	$(CC) -O1 -Wall -Werror -DHKM_NO_SVDPI -Idv/model -o $(BUILD)/model_test/hk_model_test \
	  $(MODEL_SRC) dv/model/hk_model_test.c
	$(BUILD)/model_test/hk_model_test > $(BUILD)/model_test/self_test.log 2>&1 || \
	  { tail -n 20 $(BUILD)/model_test/self_test.log; exit 1; }
	$(BUILD)/model_test/hk_model_test seeds=20 > $(BUILD)/model_test/sweep.log 2>&1 || \
	  { tail -n 20 $(BUILD)/model_test/sweep.log; exit 1; }
	tail -n 1 $(BUILD)/model_test/self_test.log $(BUILD)/model_test/sweep.log

# ---- Coverage ----------------------------------------------------------------------
# Merges and checks the data of the last make test, which runs again first when
# it did not finish or a source is newer than its data.
coverage:
	if [ ! -f $(BUILD)/test/coverage.stamp ] || \
	   [ -n "$$(find rtl dv -newer $(BUILD)/test/coverage.stamp -print -quit)" ]; then \
	  $(MAKE) test; \
	fi
	python3 dv/coverage.py --list dv/tests.list --runs $(BUILD)/test \
	  --waivers dv/coverage_waivers.txt --out $(BUILD)/coverage

# ---- I/O throughput -----------------------------------------------------------------
# The I/O stream test alone, which prints the I/O read and write data figures.
io_throughput:
	mkdir -p $(BUILD)/io_throughput
	echo "top io_throughput 1" > $(BUILD)/io_throughput/tests.list
	VERILATOR="$(VERILATOR)" JOBS=$(JOBS) \
	  bash dv/run_tests.sh $(BUILD)/io_throughput/tests.list $(BUILD)/io_throughput

# ---- Mutants --------------------------------------------------------------------
# Each row of dv/mutants/mutants.tsv is a deliberate test bug, applied to a copy.
# MUTANT_ROWS limits a run to the listed row ids.
MUTANT_PARALLEL ?= 8
MUTANT_ROWS     ?=

mutants:
	python3 dv/mutants/run.py --table dv/mutants/mutants.tsv --out $(BUILD)/mutants \
	  --parallel $(MUTANT_PARALLEL) $(if $(strip $(MUTANT_ROWS)),--rows "$(MUTANT_ROWS)")

# A mutant listed as equivalent is proved equal to its unit from reset. The
# caller names the unit, the mutated copy and the output folder.
MUTANT_EQUIV_SRC = $(shell cat rtl/hk.f) dv/mutants/hk_mem_wbuf_view.sv

mutant-equiv:
	$(MUTANT_EQUIV) $(EQUIV_OUT) $(EQUIV_TOP) $(CURDIR) $(EQUIV_CANDIDATE) $(MUTANT_EQUIV_SRC)

# The same proof with the open tools, for a unit on which the check above
# gave no answer. PROVE_HINTS holds REG=COND pairs that the proof also checks.
mutant-prove:
	python3 dv/mutants/prove_equal.py --top $(PROVE_TOP) --gold $(CURDIR) \
	  --gate $(PROVE_CANDIDATE) --out $(PROVE_OUT) $(addprefix --hint ,$(PROVE_HINTS)) \
	  $(MUTANT_EQUIV_SRC)

# ---- Formal proofs ------------------------------------------------------------------
# One SymbiYosys task per property group. A failed, undecided or timed-out task
# exits nonzero and fails the target. abc needs a short TMPDIR.
FORMAL_TRACKER = alloc grant_wait grant_order order head issue issue_pass queue_order queue_prompt queue_pass queue_count queue_round queue_wait queue_wake \
                 part_limit part_counts part_grant part_order part_credit part_wait part_io part_cover
FORMAL_ENTRY   = fm32 lp64
FORMAL_RACE    = drop
FORMAL_MAINT   = fm32 small
FORMAL_RUNS    = $(addprefix formal-tracker-,$(FORMAL_TRACKER)) \
                 $(addprefix formal-entry-,$(FORMAL_ENTRY)) \
                 $(addprefix formal-race-,$(FORMAL_RACE)) \
                 $(addprefix formal-maint-,$(FORMAL_MAINT))

.PHONY: $(FORMAL_RUNS)

formal: $(FORMAL_RUNS)

# A task listed here is a known issue of doc/results.rst. Its counterexample
# is reported and does not fail the target, but a time-out, an error or an
# undecided end still does.
FORMAL_KNOWN_grant_wait = the grant wait passes its bound of 20 at step 27 with partition writes in the wait

$(addprefix formal-tracker-,$(FORMAL_TRACKER)): formal-tracker-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp timeout 600 $(SBY) -f -d $(BUILD)/formal/tracker_$* dv/formal/hk_tracker.sby $* \
	  > $(BUILD)/formal/tracker_$*.log 2>&1 || \
	  { if [ -n "$(FORMAL_KNOWN_$*)" ] && grep -q "DONE (FAIL, rc=2)" $(BUILD)/formal/tracker_$*.log; then \
	      echo "KNOWN formal-tracker-$* failed as listed: $(FORMAL_KNOWN_$*)"; exit 0; fi; \
	    tail -n 20 $(BUILD)/formal/tracker_$*.log; exit 1; }
	grep -E "summary: (Elapsed clock|engine_0|successful)|DONE" $(BUILD)/formal/tracker_$*.log

$(addprefix formal-entry-,$(FORMAL_ENTRY)): formal-entry-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp timeout 600 $(SBY) -f -d $(BUILD)/formal/entry_$* dv/formal/hk_dir_entry.sby $* \
	  > $(BUILD)/formal/entry_$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/entry_$*.log; exit 1; }
	grep -E "summary: (Elapsed clock|engine_0|successful)|DONE" $(BUILD)/formal/entry_$*.log

$(addprefix formal-race-,$(FORMAL_RACE)): formal-race-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp timeout 600 $(SBY) -f -d $(BUILD)/formal/race_$* dv/formal/hk_race_effect.sby $* \
	  > $(BUILD)/formal/race_$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/race_$*.log; exit 1; }
	grep -E "summary: (Elapsed clock|engine_0|successful)|DONE" $(BUILD)/formal/race_$*.log

$(addprefix formal-maint-,$(FORMAL_MAINT)): formal-maint-%:
	mkdir -p $(BUILD)/formal
	TMPDIR=/tmp timeout 600 $(SBY) -f -d $(BUILD)/formal/maint_$* dv/formal/hk_maint.sby $* \
	  > $(BUILD)/formal/maint_$*.log 2>&1 || { tail -n 20 $(BUILD)/formal/maint_$*.log; exit 1; }
	grep -E "summary: (Elapsed clock|engine_0|successful)|DONE" $(BUILD)/formal/maint_$*.log

# ---- Elaboration -----------------------------------------------------------------
elab: $(addprefix elab-,$(VARIANTS))

$(addprefix elab-,$(VARIANTS)): elab-%:
	$(call ELAB_CMD,$(DEFINES_$*))

# ---- Synthesis of the full design --------------------------------------------------
# One run per variant, each in its own folder with its log and reports. A run
# fails when any timed path joins an input port to an output port, and when a
# check of the netlist finds a port without delays or an endpoint without a
# timing check (listed in unconstrained.rpt). The netlist is then removed, so
# that no later step takes it.
synth: $(addprefix synth-,$(VARIANTS))

$(addprefix synth-,$(VARIANTS)): synth-%:
	mkdir -p $(BUILD)/synth/$*
	$(call SYNTH_RUN,$(BUILD)/synth/$*,$(DEFINES_$*)) > $(BUILD)/synth/$*/synth.log 2>&1 || \
	  { tail -n 20 $(BUILD)/synth/$*/synth.log; exit 1; }
	grep -E "FLOW-04[0-2]|^PORT_PATHS" $(BUILD)/synth/$*/synth.log
	$(call CONSTRAINT_CHECK,$(BUILD)/synth/$*/hk_top.v,$(BUILD)/synth/$*/unconstrained.rpt) \
	  > $(BUILD)/synth/$*/constraints.log 2>&1 || \
	  { tail -n 20 $(BUILD)/synth/$*/constraints.log; rm -f $(BUILD)/synth/$*/hk_top.v; exit 1; }
	grep -x "UNCONSTRAINED ports 0 endpoints 0 unread 0" $(BUILD)/synth/$*/constraints.log || \
	  { rm -f $(BUILD)/synth/$*/hk_top.v; exit 1; }

# ---- Layout ------------------------------------------------------------------------
# Outside continuous integration. Each build is placed and routed whole from
# its synthesized netlist with syn/config.mk and syn/hk_top.sdc, and
# syn/pnr_report.py fails the run on any unmet sign-off figure.
PNR_THREADS ?= 4

pnr: $(addprefix pnr-,$(VARIANTS))

$(BUILD)/synth/%/hk_top.v:
	$(MAKE) synth-$*

# A run that was stopped goes on from its last finished step, unless the
# netlist or the layout settings changed since, when it starts afresh. The
# log of a stopped step is removed, because the flow takes the final
# report's log as the mark that the report was made.
PNR_INPUTS = syn/hk_top.sdc syn/config.mk syn/pnr_modes.tcl tools/pnr_align.tcl

$(addprefix pnr-,$(VARIANTS)): pnr-%: $(BUILD)/synth/%/hk_top.v
	mkdir -p $(BUILD)/pnr/$*
	cat $< $(PNR_INPUTS) | sha256sum > $(BUILD)/pnr/$*/inputs.new
	cmp -s $(BUILD)/pnr/$*/inputs.new $(BUILD)/pnr/$*/inputs.sha256 || \
	  rm -rf $(addprefix $(BUILD)/pnr/$*/,results logs reports objects checkpoint summary.txt)
	mv $(BUILD)/pnr/$*/inputs.new $(BUILD)/pnr/$*/inputs.sha256
	grep -lE "Command (terminated by signal|exited with non-zero status)" \
	  $(BUILD)/pnr/$*/logs/asap7/hk_top/$*/*.log 2>/dev/null | xargs -r rm -f
	mkdir -p $(call PNR_RESULTS,$(BUILD)/pnr/$*,$*)
	cp $< $(call PNR_RESULTS,$(BUILD)/pnr/$*,$*)/1_2_yosys.v
	cp syn/hk_top.sdc $(call PNR_RESULTS,$(BUILD)/pnr/$*,$*)/1_2_yosys.sdc
	$(call PNR_CHECKPOINT_NOTE,$(BUILD)/pnr/$*) > $(BUILD)/pnr/$*/flow.log
	$(call PNR_RUN,$(BUILD)/pnr/$*,$*,$<) finish \
	  >> $(BUILD)/pnr/$*/flow.log 2>&1 || { tail -n 30 $(BUILD)/pnr/$*/flow.log; exit 1; }
	python3 syn/pnr_report.py --work $(BUILD)/pnr/$* --build $* \
	  --out $(BUILD)/pnr/$*/summary.txt

# ---- Equivalence of the routed netlists ------------------------------------------
equiv: $(addprefix equiv-,$(VARIANTS))

$(addprefix equiv-,$(VARIANTS)): equiv-%:
	$(call EQ_RUN,$(BUILD)/equiv/$*,$(call PNR_RESULTS,$(BUILD)/pnr/$*,$*)/6_final.v,$(BUILD)/synth/$*/stages,$(DEFINES_$*))

# ---- Netlists in simulation ----------------------------------------------------------
# gl-reset-*: from unknown state, every control output is known once reset ends.
# gl-smoke-*: the smoke test against the reference model, with the netlist run
# beside the RTL and compared with it at every output (dv/gl/hk_gl_shadow.sv).
# Both run on the synthesized netlist, and as gl-routed-reset-* and
# gl-routed-smoke-* on the routed one that make pnr leaves.
TB_LIST_fm32 = dv/tb/tb_top.f
TB_LIST_lp64 = dv/tb/tb_top64.f

gl: $(addprefix gl-,$(VARIANTS))

.PRECIOUS: $(BUILD)/synth/%/hk_top.v $(BUILD)/gl/%/hk_gl_top.v $(BUILD)/gl/%/routed/hk_gl_top.v

$(addprefix gl-,$(VARIANTS)): gl-%: gl-reset-% gl-smoke-% gl-routed-reset-% gl-routed-smoke-%

$(BUILD)/gl/%/hk_gl_top.v: $(BUILD)/synth/%/hk_top.v
	mkdir -p $(dir $@)
	sed 's/^module hk_top(/module hk_gl_top(/' $< > $@

gl-reset-%: $(BUILD)/gl/%/hk_gl_top.v
	printf '%s\n' $(foreach d,$(DEFINES_$*),+define+$(d)) +incdir+dv/tb rtl/hk_pkg.sv $(RAM_MODELS) > $(BUILD)/gl/$*/reset.f
	$(call GL_SIM,$(BUILD)/gl/$*/reset.f,$(BUILD)/synth/$*/hk_top.v dv/gl/tb_gl_reset.sv,tb_gl_reset,) > $(BUILD)/gl/$*/reset.log 2>&1 || \
	  { tail -n 30 $(BUILD)/gl/$*/reset.log; exit 1; }
	grep -E "^(ERROR|DATA_X|TEST)" $(BUILD)/gl/$*/reset.log
	grep -q "^TEST PASSED" $(BUILD)/gl/$*/reset.log

gl-smoke-%: $(BUILD)/gl/%/hk_gl_top.v
	$(call GL_SIM,$(TB_LIST_$*),$< dv/gl/hk_gl_shadow.sv dv/gl/hk_gl_bind.sv \
	  $(shell cat dv/tb/tb_top.c.f),tb_top,+test=smoke +seed=1) > $(BUILD)/gl/$*/smoke.log 2>&1 || \
	  { tail -n 30 $(BUILD)/gl/$*/smoke.log; exit 1; }
	grep -E "^(GL_COMPARE|TEST)" $(BUILD)/gl/$*/smoke.log
	grep -q "^TEST PASSED" $(BUILD)/gl/$*/smoke.log

# $(1) is the build. The routed netlist is never made here, because a layout
# takes hours.
define GL_ROUTED_RULES
$(call PNR_RESULTS,$(BUILD)/pnr/$(1),$(1))/6_final.v:
	@echo "no routed netlist of $(1): run make pnr-$(1) first"; exit 1

$(BUILD)/gl/$(1)/routed/hk_top.v: $(call PNR_RESULTS,$(BUILD)/pnr/$(1),$(1))/6_final.v
	mkdir -p $$(dir $$@)
	cp $$< $$@

$(BUILD)/gl/$(1)/routed/hk_gl_top.v: $(BUILD)/gl/$(1)/routed/hk_top.v
	sed 's/^module hk_top\b/module hk_gl_top/' $$< > $$@

gl-routed-reset-$(1): $(BUILD)/gl/$(1)/routed/hk_top.v
	printf '%s\n' $(foreach d,$(DEFINES_$(1)),+define+$(d)) +incdir+dv/tb rtl/hk_pkg.sv $(RAM_MODELS) > $(BUILD)/gl/$(1)/routed/reset.f
	$(call GL_SIM,$(BUILD)/gl/$(1)/routed/reset.f,$$< dv/gl/tb_gl_reset.sv,tb_gl_reset,) > $(BUILD)/gl/$(1)/routed/reset.log 2>&1 || \
	  { tail -n 30 $(BUILD)/gl/$(1)/routed/reset.log; exit 1; }
	grep -E "^(ERROR|DATA_X|TEST)" $(BUILD)/gl/$(1)/routed/reset.log
	grep -q "^TEST PASSED" $(BUILD)/gl/$(1)/routed/reset.log

gl-routed-smoke-$(1): $(BUILD)/gl/$(1)/routed/hk_gl_top.v
	$(call GL_SIM,$(TB_LIST_$(1)),$$< dv/gl/hk_gl_shadow.sv dv/gl/hk_gl_bind.sv \
	  $(shell cat dv/tb/tb_top.c.f),tb_top,+test=smoke +seed=1) > $(BUILD)/gl/$(1)/routed/smoke.log 2>&1 || \
	  { tail -n 30 $(BUILD)/gl/$(1)/routed/smoke.log; exit 1; }
	grep -E "^(GL_COMPARE|TEST)" $(BUILD)/gl/$(1)/routed/smoke.log
	grep -q "^TEST PASSED" $(BUILD)/gl/$(1)/routed/smoke.log
endef

$(foreach v,$(VARIANTS),$(eval $(call GL_ROUTED_RULES,$(v))))

clean:
	rm -rf $(BUILD)
