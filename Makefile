SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help
MAKEFLAGS += --no-builtin-rules

# a recipe that fails leaves no target behind, so a later run cannot take a partial result
.DELETE_ON_ERROR:

include syn/synth.mk
include tools/tools.mk

BUILD := build
JOBS ?= $(shell nproc)
VENV := $(BUILD)/venv
PYTHON := $(abspath $(VENV))/bin/python

include formal/formal.mk

# shipped builds: top and file list
BUILDS := ue ue2
TOP_ue := ff_scf_ue
FILES_ue := rtl/ff_scf_ue.f
TOP_ue2 := ff_scf_ue2
FILES_ue2 := rtl/ff_scf_ue2.f

# simulation models of the macros, which lint and elab read beside the RTL
MACRO_MODELS := $(foreach macro,$(SYNTH_MACROS),dv/models/$(macro).sv)

TEST_LIST := dv/tests.list
RELEASE_LIST := dv/release.list
TEST_TIMEOUT ?= 900

# units whose tests pass; their mutants run in CI
MUTANT_UNITS := ff_csr ff_llr_buf ff_hyp_sched ff_rate_rec ff_frozen ff_sc_core ff_psum ff_flip ff_crc ff_dci_out ff_scl
UNITS ?= $(MUTANT_UNITS)

RTL_SOURCES := $(wildcard rtl/*.sv rtl/*/*.sv)
DV_SOURCES := $(shell find dv formal -name '*.sv' -o -name '*.svh' | sort)

.PHONY: help venv check lint lint-verilator lint-slang elab test release-regression py-check bler noise-stats mutant-proofs regs-check coverage coverage-full coverage-pick synth \
  gls pnr lec mutants mutants-draw format-check tables tool-versions clean

help:
	@echo "make check         lint and elab side by side, then make test: the test command of CI"
	@echo "make lint          Verilator -Wall and slang on each shipped build"
	@echo "make elab          synthesis lint: latches, loops, undriven and multiply driven nets"
	@echo "make test          every test of $(TEST_LIST)"
	@echo "make release-regression  the tests of $(RELEASE_LIST), which run for a release and not in CI"
	@echo "make bler          full BLER sweep of the fixed-point against the double-precision model"
	@echo "make noise-stats   noise-only mean attempt length over L_full at the four points, with the Python decoder"
	@echo "make noise-stats-list  the same figure and the false finds of the list mode at its reset early-stop offset,"
	@echo "                   then the false finds alone with the early stop off"
	@echo "make neighbour-stats  false finds of the list mode for DCIs sent to an RNTI next to the enabled one"
	@echo "make synth         synthesis and timing at the slow corner"
	@echo "make gls           top-level tests of the netlists of make synth"
	@echo "make pnr           layout of both tops at both corners, the equivalence check and make gls"
	@echo "make lec           equivalence of each routed netlist against its RTL"
	@echo "make coverage      line, branch and cover-point coverage under Verilator, of the tests of $(TEST_LIST)"
	@echo "                   but those of $(COVERAGE_OMIT)"
	@echo "make coverage-full the same of every test of $(TEST_LIST)"
	@echo "make coverage-pick make coverage-full, then choose the tests of $(COVERAGE_OMIT) again"
	@echo "make formal        SymbiYosys proofs of the LLR banks, scheduler, hypothesis iterator, dispatch, ring writer,"
	@echo "                   reorder buffer, flip list, duplicate check, list stage pointers and list selection"
	@echo "make mutants       mutants of UNITS (or the rows of MUTANT_ROWS) against their catching tests"
	@echo "make mutant-proofs  equivalence proofs of the surviving mutants and the port rules, PROOF_JOBS at once,"
	@echo "                   each pass recorded in dv/proof_record.tsv"
	@echo "make proof-record-check  each proof's recorded pass against the files that it reads now"
	@echo "make format-check  Verible format check of rtl/, dv/ and formal/"
	@echo "make tables        regenerate the constant tables"

# python environment of the test generators
$(VENV)/ready:
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install --quiet py3gpp==0.6.0 numpy
	touch $@

venv: $(VENV)/ready

# lint
lint: lint-verilator lint-slang

lint-verilator:
	$(foreach b,$(BUILDS),verilator --lint-only -Wall --top-module $(TOP_$(b)) lint/verilator.vlt $(MACRO_MODELS) -f $(FILES_$(b)) &&) true

lint-slang:
	$(foreach b,$(BUILDS),slang --quiet -Werror --top $(TOP_$(b)) $(MACRO_MODELS) -f $(FILES_$(b)) &&) true

# synthesis lint of the whole design, where a warning counts as a finding too
elab:
	@mkdir -p $(BUILD)/elab
	@for b in $(BUILDS); do echo "elab $$b"; done
	$(foreach b,$(BUILDS),$(call ELAB,$(TOP_$(b)),$(FILES_$(b)),$(MACRO_MODELS)) > $(BUILD)/elab/$(b).log 2>&1 \
	  || { cat $(BUILD)/elab/$(b).log; exit 1; }; \
	  if grep -E '^(Warning|ERROR)' $(BUILD)/elab/$(b).log; then exit 1; fi;)

# the test command: lint and elab side by side on up to JOBS jobs, then the tests on JOBS
check: venv
	@failed=0; \
	$(MAKE) -k -j $(JOBS) lint-verilator lint-slang elab || failed=1; \
	$(MAKE) test || failed=1; \
	[[ $$failed -eq 0 ]]

# tests
# the register header and Python checks run beside the tests in one of the JOBS slots, which the
# tests take over when the checks end, and fail the target without stopping them; with a single slot
# they run after the tests, so that no core is shared
CHECKS_DONE = $(BUILD)/test/checks.done
test: venv
	@mkdir -p $(BUILD)/test
	@rm -f $(CHECKS_DONE); \
	failed=0; checks=; slot_file=; test_jobs=$(JOBS); \
	if (( $(JOBS) > 1 )); then \
	  { status=0; $(MAKE) -s regs-check py-check PY_JOBS=1 || status=$$?; touch $(CHECKS_DONE); exit $$status; } & \
	  checks=$$!; \
	  slot_file=$(CHECKS_DONE); \
	  test_jobs=$$(( $(JOBS) - 1 )); \
	fi; \
	TEST_SIM='$(TEST_SIM)' TEST_RANDOM_START='$(TEST_RANDOM_START)' JOBS=$$test_jobs \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) TEST_SLOT_FILE=$$slot_file \
	  scripts/run_tests.sh $(TEST_LIST) $(BUILD)/test || failed=1; \
	if [[ -n $$checks ]]; then \
	  wait $$checks || failed=1; \
	else \
	  $(MAKE) -s regs-check py-check PY_JOBS=1 || failed=1; \
	fi; \
	[[ $$failed -eq 0 ]]

# tests of a release beyond the CI suite, under the runner and limits of make test
release-regression: venv
	@mkdir -p $(BUILD)/release
	TEST_SIM='$(TEST_SIM)' TEST_RANDOM_START='$(TEST_RANDOM_START)' JOBS=$(JOBS) \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) \
	  scripts/run_tests.sh $(RELEASE_LIST) $(BUILD)/release

# worker processes of the Python checks, which run NumPy on one BLAS thread each; OMP_NUM_THREADS is
# not exported here because nproc obeys it, and JOBS would then be 1
PY_JOBS ?= $(JOBS)
py-check bler noise-stats noise-stats-list: export OPENBLAS_NUM_THREADS := 1
py-check bler noise-stats noise-stats-list: export MKL_NUM_THREADS := 1

# the vector generator's own checks, the floating-point peer, the attempt lengths and a short BLER run
py-check: venv
	cd dv/py && $(PYTHON) -m unittest -q test_nr_polar test_lengths
	$(PYTHON) dv/py/bler.py
	$(PYTHON) dv/py/bler.py --mode list --jobs $(PY_JOBS)

# copies, runs and proofs of the mutants
MUTANT_WORK = $(abspath $(BUILD))/mutants

# surviving mutants proved equal to the design, m025 and m037 only in the states reached from reset
# under the rules of their users
# the m025 miter keeps only the core's own logic and cuts every unit below it, so its size does not
# follow theirs; ff_psum takes the flip and gives its decided bit only in a decision cycle and ff_crc
# reads that bit only while it is valid, so those ports are compared only then, and the last lines
# of the recipe prove both rules and that of ff_sc_dp on two copies of each unit from reset
MUTANT_CUT_m025 := ff_chan_set,ff_sc_ctrl,ff_sc_dp,ff_psum:decide_i:flip_en_i:flip_index_i:bit_o,ff_crc:bit_valid_i:bit_i,ff_flip,ff_scl
# m062 changes the merge g that the core gives the datapath in list mode, where it gives no merge
# step, and the datapath reads that g only with a merge step
MUTANT_CUT_m062 := ff_chan_set,ff_sc_ctrl,ff_sc_dp:next_merge_i:next_merge_g_i,ff_psum,ff_crc,ff_flip,ff_scl
# the files of the core miters and of the datapath proofs
MUTANT_CORE_FILES := rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_core_pkg.sv rtl/ff_psum.sv rtl/ff_sc_ctrl.sv rtl/ff_crc.sv rtl/ff_flip.sv rtl/ff_sc_core.sv
MUTANT_DP_FILES := rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_core_pkg.sv rtl/ff_sc_pe.sv rtl/ff_sc_root.sv rtl/ff_sc_dp.sv

# the proofs of make mutant-proofs
PROOF_m029 := scripts/mutant_proof.sh --from-reset dv/unit/sc_core/crc_equal.sv m029 ff_crc \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_crc.sv
PROOF_m037 := scripts/mutant_proof.sh --from-reset dv/unit/frozen/frozen_roles_equal.sv m037 ff_frozen_roles \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_frozen_roles.sv
PROOF_m025 := scripts/mutant_proof.sh --observe dv/unit/sc_core/sc_core_observed.sv $(MUTANT_CUT_m025) m025 ff_sc_core \
  $(MUTANT_CORE_FILES)
PROOF_m046 := scripts/mutant_proof.sh --from-reset dv/unit/list/list_ctrl_equal.sv m046 ff_list_ctrl \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_list_ctrl.sv
PROOF_m049 := scripts/mutant_proof.sh --from-reset dv/unit/sc_core/psum_equal.sv m049 ff_psum \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_core_pkg.sv rtl/ff_psum.sv
PROOF_m052 := scripts/mutant_proof.sh --from-reset dv/unit/list/list_ctrl_equal.sv m052 ff_list_ctrl \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_list_ctrl.sv
PROOF_m053 := scripts/mutant_proof.sh --from-reset dv/unit/sc_core/crc_equal.sv m053 ff_crc \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_crc.sv
PROOF_m062 := scripts/mutant_proof.sh --observe dv/unit/sc_core/sc_core_observed.sv $(MUTANT_CUT_m062) m062 ff_sc_core \
  $(MUTANT_CORE_FILES)
PROOF_m067 := scripts/mutant_proof.sh --mux-undef --from-reset dv/unit/sc_core/dp_equal.sv m067 ff_sc_dp \
  $(MUTANT_DP_FILES)
PROOF_m068 := scripts/mutant_proof.sh --mux-undef --from-reset dv/unit/sc_core/dp_equal.sv m068 ff_sc_dp \
  $(MUTANT_DP_FILES)
PROOF_rule_ff_psum := scripts/port_rule_proof.sh ff_psum:decide_i:flip_en_i:flip_index_i:bit_o \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_core_pkg.sv rtl/ff_psum.sv
PROOF_rule_ff_crc := scripts/port_rule_proof.sh ff_crc:bit_valid_i:bit_i \
  rtl/ff_pkg.sv rtl/ff_tables_pkg.sv rtl/ff_crc.sv
PROOF_rule_ff_sc_dp := scripts/port_rule_proof.sh ff_sc_dp:next_merge_i:next_merge_g_i \
  $(MUTANT_DP_FILES)

# longest first, so that the short proofs fill in beside the long ones
PROOFS := m067 m068 rule_ff_sc_dp rule_ff_crc m052 m046 m053 m029 m049 rule_ff_psum m037 m062 m025

# Each proof is one solver process whose limit is wall time, so at most one proof a core runs at
# once and nothing else should share the cores. A pass writes the proof's fingerprint into
# dv/proof_record.tsv, and a failure removes it.
PROOF_JOBS ?= $(JOBS)
mutant-proofs:
	$(MAKE) -k -O -j $(PROOF_JOBS) $(addprefix proof-,$(PROOFS))

.PHONY: $(addprefix proof-,$(PROOFS)) proof-record-check
$(addprefix proof-,$(PROOFS)): proof-%:
	MUTANT_WORK=$(MUTANT_WORK) scripts/proof_record.sh run $* $(PROOF_$*)

# every proof's recorded pass against the files that it reads now, in seconds
proof-record-check:
	@failed=0; \
	$(foreach proof,$(PROOFS),scripts/proof_record.sh check $(proof) $(PROOF_$(proof)) || failed=1;) \
	scripts/proof_record.sh others $(PROOFS) || failed=1; \
	if ((failed)); then echo "rerun make mutant-proofs for the proofs above"; exit 1; fi; \
	echo "every proof of make mutant-proofs has a recorded pass on the files that it reads"

# the full BLER sweep of the measured targets, about ten minutes
bler: venv
	$(PYTHON) dv/py/bler.py --full
	$(PYTHON) dv/py/bler.py --full --mode list --jobs $(PY_JOBS)

# fails when the mean plus three standard errors passes 0.60 at any point
NOISE_DRAWS ?= 200000
noise-stats: venv
	$(PYTHON) dv/py/noise_stats.py --draws $(NOISE_DRAWS) --jobs $(PY_JOBS)

# list mode at the reset early-stop offset, judged on the length rule and on at most 3 FOUND over the 80,000
# draws, then with the early stop off, judged on the FOUND count alone
.PHONY: noise-stats-list
NOISE_LIST_DRAWS ?= 20000
noise-stats-list: venv
	@status=0; \
	$(PYTHON) dv/py/noise_stats.py --mode list --draws $(NOISE_LIST_DRAWS) --jobs $(PY_JOBS) || status=1; \
	$(PYTHON) dv/py/noise_stats.py --mode list --list-stop 65535 --found-only --draws $(NOISE_LIST_DRAWS) \
	  --jobs $(PY_JOBS) || status=1; \
	exit $$status

# false FOUND of list mode for DCIs sent to an RNTI next to the only enabled one, 1,000 draws a point;
# fails on any FOUND, or when the DCI sent to the enabled RNTI misses more than 1%
.PHONY: neighbour-stats
NEIGHBOUR_DRAWS ?= 1000
neighbour-stats: export OPENBLAS_NUM_THREADS := 1
neighbour-stats: export MKL_NUM_THREADS := 1
neighbour-stats: venv
	$(PYTHON) dv/py/neighbour_stats.py --draws $(NEIGHBOUR_DRAWS) --jobs $(PY_JOBS)

regs-check:
	printf '%s\n' '#include "ff_scf_regs.h"' \
	  '_Static_assert(FF_SCF_RECORD(7) == 0x21Cu, "record window");' \
	  '_Static_assert(FF_SCF_ID_VALUE == (FF_SCF_FIELD_SET(FF_SCF_ID_MAGIC, FF_SCF_ID_MAGIC) | FF_SCF_FIELD_SET(FF_SCF_ID_MAJOR, FF_SCF_ID_RELEASE_MAJOR) | FF_SCF_FIELD_SET(FF_SCF_ID_MINOR, FF_SCF_ID_RELEASE_MINOR)), "id fields");' \
	  '_Static_assert(FF_SCF_ID_VALUE == 0x46460101u && FF_SCF_FIELD_GET(FF_SCF_ID_VALUE, FF_SCF_ID_MAJOR) == 1u && FF_SCF_FIELD_GET(FF_SCF_ID_VALUE, FF_SCF_ID_MINOR) == 1u, "release 1.1");' \
	  '_Static_assert(FF_SCF_FIELD_SET(FF_SCF_CAND_SIZE_MASK, 0xFu) == 0x000F0000u, "size mask");' \
	  '_Static_assert(FF_SCF_FIELD_GET(0x80000000u, FF_SCF_RNTI_ENABLE) == 1u, "rnti enable");' \
	  '_Static_assert(FF_SCF_MODE == 0x02Cu && FF_SCF_FIELD_SET(FF_SCF_MODE_DECODE, FF_SCF_MODE_DECODE_LIST) == 1u, "mode");' \
	  '_Static_assert(FF_SCF_MODE_RESET == FF_SCF_FIELD_SET(FF_SCF_MODE_LIST_STOP, FF_SCF_MODE_LIST_STOP_RESET), "list stop reset");' \
	  '_Static_assert(FF_SCF_FIELD_GET(0xFFFFFFFFu, FF_SCF_MODE_LIST_STOP) == FF_SCF_MODE_LIST_STOP_OFF, "list stop width");' \
	  '_Static_assert(FF_SCF_RING_WR == 0x03Cu, "ring write pointer");' \
	  '_Static_assert(FF_SCF_ERR_RING_ERROR == 0x80u, "ring error");' \
	  '_Static_assert(FF_SCF_FIELD_SET(FF_SCF_RING_SIZE_LOG, FF_SCF_RING_SIZE_LOG_MAX) == 0xCu, "ring size");' \
	  '_Static_assert(FF_SCF_FIELD_GET(0x02080006u, FF_SCF_BUILD_OUTSTANDING) == 2u, "outstanding bursts");' \
	  '_Static_assert(FF_SCF_FIELD_GET(0x02080006u, FF_SCF_BUILD_SINK) == FF_SCF_BUILD_SINK_RING, "sink");' |\
	  gcc -fsyntax-only -std=c11 -Wall -Wextra -Werror -Isw -x c -
	@echo "register header compiles"

# coverage: the same testbench under Verilator
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_SOURCES := rtl
# the per-cycle code of the core unit and register testbenches is built at -O1, which runs their
# tests three times as fast with the same coverage data; the top-level testbenches stay at -O0, because
# their main initial block becomes one coroutine of some 360,000 lines, which took more than 23 CPU
# minutes and 2.5 GB to compile at -O1
VERILATOR_COVERAGE_OPT := $$(case @MODEL@ in */dv_unit_sc_core_files-* | */dv_tb_regs_files-*) echo -O1 ;; *) echo -O0 ;; esac)
# no toggle coverage, which the gate does not read; no expression coverage either: Verilator 5.052
# evaluates its probes after an early return of a function, so a testbench function that returns on an
# empty queue dereferences a null handle
VERILATOR_COVERAGE_BUILD := verilator --binary --coverage-line --coverage-user \
  --timing --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  -j @BUILD_JOBS@ \
  -MAKEFLAGS "OPT_FAST=$(VERILATOR_COVERAGE_OPT) OPT_SLOW=-O0 OPT_GLOBAL=$(VERILATOR_COVERAGE_OPT)" \
  --top-module @TOP@ -f @FILES@ --Mdir @MODEL@/obj -o sim
VERILATOR_COVERAGE_RUN := @MODEL@/obj/sim +verilator+rand+reset+2 +verilator+seed+@SEED@ @PLUSARGS@

# tests left out of the coverage run, since the others hit every point that they hit; make coverage-full
# runs every test, and make coverage-pick chooses them again from that run
COVERAGE_OMIT ?= dv/coverage_omit.txt
COVERAGE_EXCLUSIONS := dv/coverage_exclusions.txt
COVER_POINTS := dv/cover_points.txt
COVERAGE_GATE := 90

# the figures are printed even when a run failed, and then the target fails
coverage: venv
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@runs=0; \
	TEST_BUILD='$(VERILATOR_COVERAGE_BUILD)' TEST_SIM='$(VERILATOR_COVERAGE_RUN)' \
	  JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) TEST_OMIT=$(COVERAGE_OMIT) \
	  TEST_SECONDS=$(abspath $(BUILD))/test TEST_INPUTS=$(abspath $(BUILD))/test \
	  scripts/run_tests.sh $(TEST_LIST) $(COVERAGE_DIR) || runs=1; \
	COVERAGE_GATE=$(COVERAGE_GATE) \
	  scripts/coverage_summary.sh $(COVERAGE_DIR) $(COVERAGE_SOURCES) $(COVERAGE_EXCLUSIONS) $(COVER_POINTS) \
	  && [[ $$runs -eq 0 ]]

coverage-full:
	$(MAKE) coverage COVERAGE_OMIT=

coverage-pick: coverage-full
	python3 scripts/coverage_pick.py $(COVERAGE_DIR) $(COVER_POINTS) dv/coverage_omit.txt

# synthesis
# every run is checked before the target fails: no negative slack at the clock of the constraints,
# and no top over its register budget
synth: $(foreach top,$(SYNTH_TOPS),$(BUILD)/synth/$(top)/report.txt)
	@failed=0; \
	$(foreach top,$(SYNTH_TOPS),python3 scripts/synth_report.py $(BUILD)/synth/$(top) $(top) \
	  $(SYNTH_REGISTER_BUDGET_$(top)) || failed=1;) \
	[[ $$failed -eq 0 ]]

$(BUILD)/synth/%/report.txt: $(RTL_SOURCES) $(wildcard rtl/*.f) $(SYNTH_SDC) syn/synth.mk tools/synth.tcl tools/tools.mk
	@[[ -d "$(PLATFORM_DIR)" ]] || { echo "no ASAP7 platform at $(PLATFORM_DIR); set FLOW_HOME"; exit 1; }
	@[[ -f "$(SYNTH_FILES_$*)" ]] || { echo "no file list for $*"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "synthesis of $*"
	@$(call SYNTH,$*,$(SYNTH_FILES_$*),$(@D)) > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	@$(call SYNTH_ESTIMATE,$(@D)/synth.log) | tee -a $@ || true

# gate-level tests of the synthesized tops, with the kit's cell models
GLS_LIST := dv/tb/tests_gate.list
GLS_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
GLS_CELL_MODELS = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TESTS_ue := ^gls_
GLS_TESTS_ue2 := ^gls2_
GLS_TIMEOUT ?= 1200

GLS_NETLIST = $(abspath $(BUILD))/synth/$(TOP_$(1))/netlist.v

# a netlist older than the RTL fails too, as it would not stand for the design under test
gls: venv
	@[[ -f "$(GLS_CELL_DIR)/empty.v" ]] || { echo "no cell models in $(GLS_CELL_DIR); set FLOW_HOME"; exit 1; }
	@failed=0; \
	$(foreach b,$(BUILDS),netlist=$(call GLS_NETLIST,$(b)); \
	  if [[ ! -f $$netlist ]]; then echo "no netlist $$netlist, run make synth"; failed=1; \
	  elif [[ -n "$$(find $(RTL_SOURCES) -newer $$netlist)" ]]; then \
	    echo "$$netlist is older than the RTL, run make synth"; failed=1; \
	  else \
	    TEST_SIM='$(call GLS_SIM,$(call GLS_NETLIST,$(b)),$(GLS_CELL_MODELS))' TEST_FILTER='$(GLS_TESTS_$(b))' \
	      JOBS=$(JOBS) TEST_TIMEOUT=$(GLS_TIMEOUT) PYTHON=$(PYTHON) \
	      scripts/run_tests.sh $(GLS_LIST) $(BUILD)/gls || failed=1; \
	  fi;) \
	[[ $$failed -eq 0 ]]


# layout, from the netlist of synth, with its figures checked
PNR_TOPS := ff_scf_ue ff_scf_ue2
PNR_DIR := $(BUILD)/pnr
PNR_RESULTS = $(PNR_DIR)/$(1)/results/asap7/$(1)/base

# every top is laid out and reported, each finished layout is proved equal to the RTL and the
# synthesized tops run their gate-level tests, all before the target fails
pnr:
	@failed=0; proofs=; for top in $(PNR_TOPS); do \
	  if $(MAKE) -s $(PNR_DIR)/$$top/flow.done; then proofs+=" $(LEC_DIR)/$$top/proved"; else failed=1; fi; \
	  python3 scripts/pnr_report.py $(PNR_DIR)/$$top $$top || failed=1; \
	done; \
	if [[ -n $$proofs ]]; then $(MAKE) -s -k -j2 $$proofs || failed=1; fi; \
	$(MAKE) -s gls || failed=1; \
	[[ $$failed -eq 0 ]]

$(PNR_DIR)/%/flow.done: $(BUILD)/synth/%/report.txt syn/config.mk syn/pnr_figures.tcl syn/pnr_hold.tcl syn/pnr_setup.tcl tools/pnr_route.tcl $(SYNTH_SDC)
	@[[ -d "$(FLOW_HOME)" ]] || { echo "no layout flow at FLOW_HOME"; exit 1; }
	@rm -rf $(@D) && mkdir -p $(@D)
	@echo "layout of $*"
	@$(call PNR,$*,$(@D),$(BUILD)/synth/$*/netlist.v) > $(@D)/flow.log 2>&1 || { tail -30 $(@D)/flow.log; exit 1; }
	@touch $@

# equivalence of each routed netlist; only a proof counts, and it is kept until either side changes
LEC_DIR := $(BUILD)/lec
lec: $(foreach top,$(PNR_TOPS),$(LEC_DIR)/$(top)/proved)

$(LEC_DIR)/%/proved: $(PNR_DIR)/%/flow.done tools/lec.sh tools/tools.mk
	@netlist=$(call PNR_RESULTS,$*)/6_final.v; \
	[[ -f $$netlist ]] || { echo "$*: no routed netlist"; exit 1; }; \
	echo "equivalence of $*"; \
	mkdir -p $(LEC_DIR); \
	$(call LEC,$*,$(BUILD)/synth/$*,$$netlist,$(@D)) > $(LEC_DIR)/$*.log 2>&1 \
	  || { cat $(LEC_DIR)/$*.log; echo "$*: not proved equal"; exit 1; }
	@echo "$*: equal"
	@touch $@

# mutants, all rows of UNITS or only the rows named in MUTANT_ROWS
# each copy compiles into a cache of its own, deleted after its runs, since every mutant would
# otherwise leave an image of its own in the shared cache; the baselines use the shared cache, and a
# passing run of make test stands for a baseline when nothing that it read has changed since
MUTANT_ROWS ?=
MUTANT_TEST_CACHE := $(SIM_CACHE)
mutants: override SIM_CACHE = @CACHE@
mutants: venv
	TEST_SIM='$(TEST_SIM)' SIM_COMPILE_ONLY='$(call SIM_COMPILE_ONLY,@FILES@,@TOP@)' \
	  TEST_TIMEOUT=$(TEST_TIMEOUT) PYTHON=$(PYTHON) JOBS=$(JOBS) MUTANT_WORK=$(MUTANT_WORK) \
	  TEST_SECONDS=$(abspath $(BUILD))/test TEST_CACHE=$(MUTANT_TEST_CACHE) \
	  python3 scripts/mutants.py run --units "$(UNITS)" --ids "$(MUTANT_ROWS)"

# rows added by one draw, half of them in control logic
MUTANT_DRAW ?= 10
mutants-draw:
	MUTANT_WORK=$(MUTANT_WORK) python3 scripts/mutants.py draw --count $(MUTANT_DRAW)

# format
format-check:
	@failed=0; for file in $(RTL_SOURCES) $(DV_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; failed=1; }; \
	done; [[ $$failed -eq 0 ]] && echo "$(words $(RTL_SOURCES) $(DV_SOURCES)) files formatted"

tables: venv
	$(PYTHON) scripts/gen_tables.py

tool-versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf $(BUILD)

print-%:
	@printf '%s\n' '$($*)'
