# ============================================================================
# model.mk  Murphi protocol and pipeline model checks
# ============================================================================

MODEL_SRC     := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
MODEL_GOAL    := $(.DEFAULT_GOAL)

MODEL_BUILD   ?= build/model
RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300
MODEL_FULL_TIMEOUT ?= 3600

# ---- Variants ----------------------------------------------------------------
# The protocol model is checked with one line and no request bound, and with
# two lines and one request outstanding, without the I/O writer. The stash
# runs add one I/O write to two lines, agents issue only ReadShared, Evict
# and WriteBack, and cores do not store. Each is run in both sharer
# encodings. The runs without the writer drop its inline covers. These runs
# have one QoS class and drop the inline covers of the partition.
MODEL_ONE_LINE := -e 's/^\(  NumLines *:\).*/\1 1;/' -e 's/^\(  MaxRequests *:\).*/\1 3;/'
MODEL_COARSE   := -e 's/^\(  NumPointers *:\).*/\1 1;/'
MODEL_NO_IO    := -e 's/^\(  NumWriters *:\).*/\1 0;/' -e 's/^\(  AllOps *:\).*/\1 1;/' \
                  -e 's/^\(  Stores *:\).*/\1 1;/' \
                  -e '/^ \+cover "stash/d'
MODEL_ONE_CLASS := -e '/^ \+cover "class/d'

# The class runs have two classes, partition writes at any time, one line
# with two requests outstanding, and one ordinary I/O write. Agents issue only
# ReadShared and Evict, and cores do not store.
MODEL_QOS      := -e 's/^\(  NumLines *:\).*/\1 1;/' -e 's/^\(  MaxRequests *:\).*/\1 2;/' \
                  -e 's/^\(  NumClasses *:\).*/\1 2;/' -e 's/^\(  PartWrites *:\).*/\1 1;/' \
                  -e 's/^\(  Stashes *:\).*/\1 0;/' -e 's/^\(  WriteBacks *:\).*/\1 0;/' \
                  -e '/^ \+cover "stash/d' -e '/^ \+cover "class wrong-class/d'

# The pipeline model is checked with two ways, where a miss can pass over a
# claimed way, and with one way and three lines, where a miss can find the way
# claimed and park. Filling two ways with claims takes five lines and seven
# trackers, which do not fit the time. Each run drops the covers it cannot
# reach.
MODEL_PIPE_TWO := -e '/cover "a miss parks"/d' -e '/cover "a parked miss is woken"/d'
MODEL_PIPE_ONE := -e 's/^\(  NumWays *:\).*/\1 1;/' -e 's/^\(  NumLines *:\).*/\1 3;/' \
                  -e '/cover "a miss passes over an empty claimed way"/,+1d'

MODEL_PROTOCOL := protocol_fm_one protocol_lp_one protocol_fm_two protocol_lp_two \
                  protocol_fm_stash protocol_lp_stash protocol_fm_qos protocol_lp_qos
MODEL_PIPE     := pipe pipe_park
MODEL_VARIANTS := $(MODEL_PROTOCOL) $(MODEL_PIPE)

protocol_fm_one_SRC := hk_protocol.m
protocol_lp_one_SRC := hk_protocol.m
protocol_fm_two_SRC := hk_protocol.m
protocol_lp_two_SRC := hk_protocol.m
protocol_fm_stash_SRC := hk_protocol.m
protocol_lp_stash_SRC := hk_protocol.m
protocol_fm_qos_SRC := hk_protocol.m
protocol_lp_qos_SRC := hk_protocol.m
pipe_SRC            := hk_pipe.m
pipe_park_SRC       := hk_pipe.m

protocol_fm_one_SED := $(MODEL_ONE_LINE) $(MODEL_NO_IO) $(MODEL_ONE_CLASS)
protocol_lp_one_SED := $(MODEL_ONE_LINE) $(MODEL_NO_IO) $(MODEL_COARSE) $(MODEL_ONE_CLASS)
protocol_fm_two_SED := $(MODEL_NO_IO) $(MODEL_ONE_CLASS)
protocol_lp_two_SED := $(MODEL_NO_IO) $(MODEL_COARSE) $(MODEL_ONE_CLASS)
protocol_fm_stash_SED := $(MODEL_ONE_CLASS)
protocol_lp_stash_SED := $(MODEL_COARSE) $(MODEL_ONE_CLASS)
protocol_fm_qos_SED := $(MODEL_QOS)
protocol_lp_qos_SED := $(MODEL_QOS) $(MODEL_COARSE)
pipe_SED            := $(MODEL_PIPE_TWO)
pipe_park_SED       := $(MODEL_PIPE_ONE)

MODEL_RUMUR_FLAGS := --threads 1 --deadlock-detection stuttering --colour off

# ---- Build -------------------------------------------------------------------
# Each variant is built twice: with symmetry reduction for the check, and
# without it (suffix _full) for the unreduced state counts. The unreduced
# protocol runs take longer than the check budget.
define model_variant
$(MODEL_BUILD)/$(1).m: $(MODEL_SRC)/$($(1)_SRC) $(MODEL_SRC)/model.mk
	@mkdir -p $(MODEL_BUILD)
	sed -e '' $($(1)_SED) $(MODEL_SRC)/$($(1)_SRC) > $$@

$(MODEL_BUILD)/$(1).c: $(MODEL_BUILD)/$(1).m
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --output $$@ $$< 2> $(MODEL_BUILD)/$(1).gen.log

$(MODEL_BUILD)/$(1)_full.c: $(MODEL_BUILD)/$(1).m
	$(RUMUR) $(MODEL_RUMUR_FLAGS) --symmetry-reduction off --output $$@ $$< 2> $(MODEL_BUILD)/$(1)_full.gen.log

$(MODEL_BUILD)/$(1) $(MODEL_BUILD)/$(1)_full: %: %.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $$@ $$< -lpthread
endef

$(foreach v,$(MODEL_VARIANTS),$(eval $(call model_variant,$(v))))

# ---- Runs --------------------------------------------------------------------
# A run fails on an invariant, assertion, deadlock, liveness or cover error,
# and on the time limit.
define model_run
	@status=0; \
	for v in $(1); do \
	  if timeout $(2) $(MODEL_BUILD)/$$v > $(MODEL_BUILD)/$$v.log 2>&1; then \
	    result=pass; \
	  else \
	    result=FAIL; status=1; \
	  fi; \
	  printf '%-24s %-4s %s\n' $$v $$result \
	    "$$(grep -E '^[[:space:]]*[0-9]+ states,' $(MODEL_BUILD)/$$v.log | tr -s ' \t' ' ')"; \
	done; \
	exit $$status
endef

.PHONY: model model-full

model: $(addprefix $(MODEL_BUILD)/,$(MODEL_VARIANTS))
	$(call model_run,$(MODEL_VARIANTS),$(MODEL_TIMEOUT))

model-full: $(addprefix $(MODEL_BUILD)/,$(addsuffix _full,$(MODEL_PROTOCOL) $(MODEL_PIPE)))
	$(call model_run,$(addsuffix _full,$(MODEL_PROTOCOL) $(MODEL_PIPE)),$(MODEL_FULL_TIMEOUT))

.DEFAULT_GOAL := $(MODEL_GOAL)
