# ============================================================================
# tools.mk  Commands of the synthesis, layout, simulation and equivalence tools
# ============================================================================

GATESYN  ?= gatesyn
POPPY    ?= poppy
LAYPNR   ?= laypnr
EQCHECK  ?= eqcheck

ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LEF_DIR ?= $(FLOW_HOME)/platforms/asap7/lef

# Slow-corner cell libraries first: the first Liberty file sets the time unit.
SYN_CELL_LIBS = $(ASAP7_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                $(ASAP7_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYN_MACRO_LIBS = $(ASAP7_LIB_DIR)/fakeram7_256x256.lib \
                 $(ASAP7_LIB_DIR)/fakeram7_64x256.lib
SYN_MACROS = fakeram7_256x256 fakeram7_64x256

# ---- Elaboration check --------------------------------------------------------
# Reads the whole design and refuses latches, combinational loops, undriven and
# multiply driven nets. The macro models are trusted and not judged. $(1) lists
# the macros that select the variant (none for FM32).
ELAB_CMD = $(GATESYN) lint --top hk_top --rules chip --no-latches \
           $(foreach d,$(1),-D $(d)) \
           $(foreach f,$(RAM_MODELS),--ours $(f)) -f rtl/hk.f

# ---- Second simulator -----------------------------------------------------------
# Used by dv/run_tests.sh: $1 file list, $2 top, $3 extra sources, $4 seed, $5 plusargs.
ALT_SIM      = $(POPPY) sim
ALT_SIM_RAND = --two-state=random:1 --two-state-module hk_top

# ---- Mutant equivalence --------------------------------------------------------
# Sequential equivalence from reset of one unit against its mutated copy.
MUTANT_EQUIV = CELL_LIBS="$(SYN_CELL_LIBS)" bash tools/mutant_equiv.sh

# ---- Synthesis ---------------------------------------------------------------------
# $(1) is the output folder, $(2) the macros that select the variant.
SYNTH_RUN = $(GATESYN) tools/synth.tcl $(1) $(foreach d,$(2),-define $(d)) \
            $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS) -- $(RAM_MODELS) $(shell cat rtl/hk.f)

# ---- Constraint check ------------------------------------------------------------
# laypnr's timer links a synthesized netlist with the slow-corner libraries and
# runs syn/constraint_check.tcl on it. $(1) is the netlist, $(2) the listing of
# the ports and endpoints without constraints.
CONSTRAINT_CHECK = HK_CHECK_NETLIST=$(1) HK_CHECK_LISTING=$(2) HK_CHECK_SDC=syn/hk_top.sdc \
                   HK_CHECK_LIBS="$(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)" \
                   $(LAYPNR) -no_init -exit syn/constraint_check.tcl

# ---- Layout ----------------------------------------------------------------------
# The stock OpenROAD-flow-scripts run with the router as its OpenROAD. $(1) is
# the working folder, $(2) the build name, $(3) the synthesized netlist. The
# netlist and constraints are placed as the flow's synthesis results, and -o
# keeps make from rebuilding them with the flow's own synthesis.
# tools/pnr_align.tcl runs as the hook before every step that times.
# PNR_CHECKPOINT gives each build a checkpoint folder of its own, from which
# laypnr goes on within a stopped step where its build keeps checkpoints. The
# flow's make keeps the results of the finished steps in any case.
PNR_RESULTS = $(abspath $(1))/results/asap7/hk_top/$(2)
PNR_ALIGN   = $(abspath tools/pnr_align.tcl)
PNR_HOOKS   = $(foreach step,FLOORPLAN GLOBAL_PLACE RESIZE DETAIL_PLACE REPAIR_TIMING_POST_PLACE CTS \
                GLOBAL_ROUTE DETAIL_ROUTE FINAL_REPORT,PRE_$(step)_TCL=$(PNR_ALIGN))
PNR_RUN = PNR_CHECKPOINT=$(abspath $(1))/checkpoint \
          $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
          WORK_HOME=$(abspath $(1)) FLOW_VARIANT=$(2) \
          HK_NETLIST=$(abspath $(3)) HK_SYN_DIR=$(abspath syn) \
          OPENROAD_EXE=$(shell command -v $(LAYPNR)) NUM_CORES=$(PNR_THREADS) $(PNR_HOOKS) \
          -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc

# Tells in the log whether this laypnr keeps checkpoints at all ($(1) the
# working folder); a plain build refuses -checkpoint.
PNR_CHECKPOINT_NOTE = { if $(LAYPNR) -checkpoint $(abspath $(1))/checkpoint_probe -exit /dev/null >/dev/null 2>&1; \
          then echo "checkpoints kept in $(abspath $(1))/checkpoint"; \
          else echo "checkpoints: this laypnr build keeps none, so a stopped run goes on from its last finished step"; fi; \
          rm -rf $(abspath $(1))/checkpoint_probe; }

# ---- Equivalence -----------------------------------------------------------------
# $(1) working folder, $(2) netlist, $(3) synthesis stages, $(4) variant macros
EQ_RUN = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) bash tools/eqcheck.sh $(1) $(2) $(3) $(4)

# ---- Netlist simulation ------------------------------------------------------------
# The kit's cell models, used where they lie, with timing paths and checks off.
# $(1) file list, $(2) netlist and extra sources, $(3) top, $(4) plusargs
GL_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS     = $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v
GL_SIM       = $(POPPY) sim -f $(1) $(GL_CELLS) $(2) --top $(3) --seed 1 -nospecify --threads 2 --build-threads 2 \
               --timescale 1ns/1ps $(4)
