# ============================================================================
# config.mk  Layout settings of hk_top for ASAP7
# ============================================================================

# ---- Design ------------------------------------------------------------------
# HK_SYN_DIR is this folder, HK_NETLIST the synthesized netlist of one build;
# the make target that calls the flow sets both.
export PLATFORM       = asap7
export DESIGN_NAME    = hk_top
export DESIGN_NICKNAME = hk_top

export SYNTH_NETLIST_FILES = $(HK_NETLIST)
export VERILOG_FILES       = $(HK_NETLIST)
export SDC_FILE            = $(HK_SYN_DIR)/hk_top.sdc

# ---- Corners -----------------------------------------------------------------
# The slow corner drives every step; the fast corner is timed beside it, so
# hold repair sees both. The macros have a single Liberty view, used at both.
# CORNERS is left unset on purpose: the flow then reads the slow corner alone,
# and pnr_modes.tcl, sourced before every step that times, gives each corner
# of HK_CORNERS a timing mode of its own, so that the port clock can follow
# the tree of each corner. Two scenes in one mode would share one port clock
# latency, and scenes added beside the flow's own more than double the
# memory of timing.
export CORNER       = WC
export HK_CORNERS   = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ---- Macros ------------------------------------------------------------------
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                         $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                         $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export GDS_ALLOW_EMPTY  = fake.*

# Each macro has its 525 pins on one long side. With 2 um halos the macros
# stood side by side 2 um apart, and a channel that must carry a side's
# nets out had a few tracks for thousands of them, so global routing failed.
# A 10 um halo left and right keeps channels of 20 um between macros.
export MACRO_PLACE_HALO = 10 4

# ---- Floorplan ---------------------------------------------------------------
# The 37 macros take about 70 percent of the synthesized area. A core of 2.5
# times that area leaves room for repair buffers and for the channels between
# the macros, where the standard cells are placed at up to 60 percent.
export CORE_UTILIZATION  = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# ---- Repair --------------------------------------------------------------------
# The platform bars every xp cell, the hold buffers HB1xp67 to HB4xp67 among
# them, so hold was padded with BUFx2 and BUFx4 at about 13 ps each at BC.
# Some 70,000 register paths need padding there, and repair stopped at its
# buffer limit before hold was met. The list below is the platform's with the
# hold buffers let through; override keeps the platform from resetting it.
override export DONT_USE_CELLS = *x1p*_ASAP7* *xp33_ASAP7* *xp5_ASAP7* *xp25_ASAP7* \
                                 *xp2_ASAP7* *xp75_ASAP7* INVxp67_ASAP7* NAND2xp67_ASAP7* \
                                 NOR2xp67_ASAP7* AOI31xp67_ASAP7* OAI31xp67_ASAP7* SDF* ICG*

# Hold is repaired on estimated wires before detailed routing and not again
# after it. Routed wires moved hold checks at BC by up to 24 ps: with repair
# aiming 20 ps above zero, the FM32 layout ended at -4.3 ps from slice_id to
# the P2 operation register. Hold repair aims 40 ps above zero.
export HOLD_SLACK_MARGIN = 40

# ---- Sign-off figures --------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(HK_SYN_DIR)/pnr_signoff.tcl

# ---- Run ---------------------------------------------------------------------
export NUM_CORES ?= 4
