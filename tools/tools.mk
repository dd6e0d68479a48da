# command lines of the simulator, synthesis, layout and equivalence tools

# simulation: compile and run in one step, assertions on
SIM := poppy sim
# one simulation thread and one build thread a test, since the tests run side by side on every core,
# and a compile cache shared by the tests of one file list
SIM_CACHE ?= $(abspath $(BUILD))/sim-cache
TEST_SIM = $(SIM) --threads 1 --build-threads 1 --cache $(SIM_CACHE) --stop-after-errors 10 -f @FILES@ --top @TOP@ \
  --seed @SEED@ @PLUSARGS@
TEST_RANDOM_START := --two-state=random:@SEED@ --two-state-module @MODULE@

# gate-level runs: the netlist and the cell models as arguments, specify blocks off, four-state
GLS_SIM = $(SIM) -nospecify -f @FILES@ $(1) $(2) --top @TOP@ --seed @SEED@ @PLUSARGS@

# a mutant that does not compile is no kill, so compile it alone first
SIM_COMPILE_ONLY = $(SIM) -f $(1) --top $(2) --lint-only

# elab: latches, loops, undriven and multiply driven nets are refused
ELAB = gatesyn lint --top $(1) --rules chip --no-latches $(foreach model,$(3),--ours $(model)) -f $(2)

# synthesis at the slow corner with the macros' Liberty last
SYNTH_THREADS ?= 2
# the tool's notes on its layout estimate and latest path, copied into the report
SYNTH_ESTIMATE = grep -E 'FLOW-04[012]' $(1)

SYNTH = SYNTH_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" \
  SYNTH_LEFS="$(SYNTH_LEFS)" \
  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" \
  SYNTH_BLACKBOXES="$(SYNTH_BLACKBOXES)" \
  SYNTH_THREADS=$(SYNTH_THREADS) \
  gatesyn --run-record $(3)/run.json tools/synth.tcl $(1) $(2) $(SYNTH_SDC) $(3)

# layout and equivalence, for the release flow
LAYPNR := $(shell command -v laypnr)
EQCHECK := eqcheck

# layout: the stock flow in folder $(2) with the router in place of OpenROAD
# $(1) top, $(2) work folder, $(3) synthesized netlist
PNR_CORES ?= 4
PNR = (cd $(2) && MAKEFLAGS= make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(abspath $(2)) \
  DESIGN_NAME=$(1) SYNTH_NETLIST_FILES=$(abspath $(3)) \
  OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) finish)

# equivalence of a routed netlist against the reference that synthesis wrote
# $(1) top, $(2) synthesis folder, $(3) routed netlist, $(4) work folder
LEC_WALL_S ?= 3000
LEC = LEC_LIBS="$(SYNTH_CELL_LIBS) $(SYNTH_MACRO_LIBS)" LEC_WALL_S=$(LEC_WALL_S) \
  tools/lec.sh $(1) $(2) $(3) $(4)

TOOL_VERSIONS := \
  gatesyn --version; \
  poppy --version; \
  eqcheck --version; \
  laypnr -version
