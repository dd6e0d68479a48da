# layout of ff_scf_ue or ff_scf_ue2 from its synthesized netlist
# DESIGN_NAME and SYNTH_NETLIST_FILES come from the project Makefile
FF_SYN_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME ?= ff_scf_ue
export DESIGN_NICKNAME = $(DESIGN_NAME)
export SDC_FILE = $(FF_SYN_DIR)/ff_scf.sdc

# the reset net gets its buffer tree here, so recovery and removal are timed
export RESET_TREE_BUILT = 1

# LLR banks and record FIFO
FF_MACROS = fakeram7_2048x39 fakeram7_256x32
export ADDITIONAL_LEFS = $(foreach macro,$(FF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(FF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.60

# timing is repaired on estimated wires, so leave room for the routed ones
export SETUP_SLACK_MARGIN = 60
export HOLD_SLACK_MARGIN = 30

# hold repair past the stock buffer cap, after the clock tree
export POST_CTS_TCL = $(FF_SYN_DIR)/pnr_hold.tcl

# setup repair after global route to a margin wider than the stock one, for the routed wires
export POST_GLOBAL_ROUTE_TCL = $(FF_SYN_DIR)/pnr_setup.tcl

# hold and setup repair on the routed and extracted wires, then routing again
export ROUTED_HOLD_MARGIN = 10
export POST_DETAIL_ROUTE_TCL = $(abspath $(FF_SYN_DIR)/../tools/pnr_route.tcl)

# per-corner figures, routed nets and the clock after the final report
export POST_FINAL_REPORT_TCL = $(FF_SYN_DIR)/pnr_figures.tcl
