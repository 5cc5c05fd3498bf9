# Lavenham-FE layout settings

# The caller gives the run's name, its top module, the synthesized netlist and
# the repository root (LAYOUT_TOP, LAYOUT_MODULE, LAYOUT_NETLIST, LAYOUT_ROOT).
# A reduced top has a name of its own and the module of its unit, whose ports
# and generated port delays (make layout-sdc) it takes. A unit without them
# gets the uniform budget.
export PLATFORM            = asap7
export DESIGN_NAME         = $(LAYOUT_MODULE)
export DESIGN_NICKNAME     = $(LAYOUT_TOP)
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE            = $(firstword $(wildcard $(LAYOUT_ROOT)/syn/layout/$(LAYOUT_TOP).sdc \
                               $(LAYOUT_ROOT)/syn/layout/$(LAYOUT_MODULE).sdc) \
                               $(LAYOUT_ROOT)/syn/layout/constraints.sdc)

# RAM macros that the RAM wrappers place
LAYOUT_MACROS = \
  fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_256x32 \
  fakeram7_256x34 fakeram7_128x64 fakeram7_64x21 fakeram7_64x25 \
  fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(LAYOUT_MACROS:%=$(PLATFORM_DIR)/lef/%.lef)
export ADDITIONAL_LIBS = $(LAYOUT_MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

# The macros have no layout of their own
export GDS_ALLOW_EMPTY = fake.*

# Corners: slow for setup, fast for hold
# The macros have one timing model, which both corners read.
export CORNER        = WC
export CORNERS       = WC BC
export WC_LIB_FILES  = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES  = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN      = 2
export MACRO_PLACE_HALO = 2 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_ROOT)/syn/layout/macro_snap.tcl
export PLACE_DENSITY_LB_ADDON = 0.10

# Spread the reduced FTQ further
# It keeps the 5,369 ports of the full queue, which need a longer die edge
# than its cells fill at 45 %.
ifeq ($(LAYOUT_TOP),lvf_ftq_8)
export CORE_UTILIZATION = 40
endif

# Lead the TAGE-SC register file pins out beside the macros
# Each register file has over 200 pins on one vertical edge, with supply
# straps 24 nm behind them. The router landed vias at the pin centres, too
# near the straps, so the layer above is blocked over the pins and the
# channels on the pin side are 8 um wide for the pins' own wires.
ifeq ($(LAYOUT_TOP),lvf_tage_sc)
export MACRO_PLACE_HALO = 8 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_ROOT)/syn/layout/macro_pin_access.tcl
endif

# Lead the micro-op cache's register file pins out beside the macros
# The data and tag arrays use the same register files as TAGE-SC. The IFU
# holds the micro-op cache, so its layout places the same macros.
# Hold is repaired on estimated wires with 10 ps to spare, because a fill
# register's path to a data register file's write pin, which needs 50 ps of
# hold, came out 0.2 ps short at BC after routing.
ifneq ($(filter lvf_uop_cache lvf_ifu,$(LAYOUT_TOP)),)
export MACRO_PLACE_HALO = 8 2
export POST_MACRO_PLACE_TCL = $(LAYOUT_ROOT)/syn/layout/macro_pin_access.tcl
export HOLD_SLACK_MARGIN = 10
endif

# Threads of one run
# The machine is shared, so one run takes three at most.
export NUM_CORES ?= 3
