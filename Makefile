# Vyborg-OFDM build and check targets

SHELL := /bin/bash
ROOT := $(abspath .)
BUILD ?= $(ROOT)/build
SEED ?= 1
JOBS ?= $(shell nproc)
BLOCK ?=

VERILATOR ?= verilator
PYTHON ?= python3

VFLAGS_SIM := --binary --timing --assert -j 4 --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style --top-module
SIM_PLUSARGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# NumPy checks are dv/py/test_<name>.py, run as py_<name>.
# Unit testbenches live in dv/unit/<name>/ with tb.f and a module tb_<name>.
# Top-level tests live in dv/top/ and are listed in dv/top/tests.mk.
UNIT_TESTS := $(sort $(notdir $(patsubst %/tb.f,%,$(wildcard dv/unit/*/tb.f))))
PY_TESTS := $(sort $(patsubst dv/py/test_%.py,py_%,$(wildcard dv/py/test_*.py)))
TOP_TESTS :=
-include dv/top/tests.mk
KNOWN_FAIL :=
KNOWN_MISS :=
-include dv/known_fail.mk

TESTS := $(PY_TESTS) $(UNIT_TESTS) $(TOP_TESTS)

# Every build of one build folder shares a compiler cache, the planted-fault copies included
export CCACHE_DIR ?= $(BUILD)/ccache

.PHONY: all lint elab test test-list long synth pnr netlist formal mutants sqnr coverage \
  coverage-report clean
all: lint test elab

lint:
	@bash scripts/lint.sh $(BUILD)/lint

elab:
	@bash scripts/elab.sh $(BUILD)/elab

# The shared top-level build starts first, and the longest tests start as early as they can.
# Top-level tests wait for the build without holding a job slot. LONG_FIRST lists the tests
# that took 5 s of CPU time or more, longest first, from single runs of each.
TOP_BUILT := $(BUILD)/results/tb_top_build
LONG_FIRST := py_phase_tracking tps_rate_change_2k far_echo_drop_205_2k far_echo_drop_155_2k far_echo_slip_drop_205_2k noise_2k_64qam_30 noise_2k_64qam_10 noise_2k_16qam_10 fallback_2k fallback_grid_2k fallback_none_2k restart_fade_2k restart_fade_1d_2k no_pilots_levels_2k \
  restart_branch_fade_2k_2b restart_cut_taps_2k restart_cut_1d_taps_2k level_fade_frame_2k \
  delay_step_62_2k delay_step_119_2k lock_forced_8k restart_false_acq_2k acq_2k stop_running est_1d_invariant acq_2k_g32 slip_insert slip_drop \
  backpressure_drop input_pacing_2b input_pacing stop_no_signal_2b stop_no_signal \
  regs_reset_traffic gisync2 gisync gisync_echo loops pilot
TEST_ORDER := $(filter $(TESTS),$(LONG_FIRST)) $(filter-out $(LONG_FIRST),$(TESTS))

test:
	@rm -rf $(BUILD)/results && mkdir -p $(BUILD)/results
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(if $(TOP_TESTS),$(TOP_BUILT)) \
	  $(addprefix $(BUILD)/results/,$(TEST_ORDER)) || true
	@bash scripts/summary.sh $(BUILD)/results "$(TESTS)" "$(KNOWN_FAIL)"

test-list:
	@echo $(TESTS)

# make coverage runs the test suite once, built with line, branch and cover-point counts,
# and judges both the tests and the coverage of the tests that passed. coverage-report
# judges the coverage of the last make test COVERAGE=1 again.
COVERAGE ?= 0
export VB_COVERAGE := $(COVERAGE)

coverage:
	@$(MAKE) --no-print-directory test COVERAGE=1; status=$$?; \
	  $(MAKE) --no-print-directory coverage-report || status=1; exit $$status

coverage-report:
	@$(PYTHON) scripts/coverage.py $(BUILD) "$(KNOWN_MISS)" $(filter-out $(PY_TESTS),$(TESTS))

$(TOP_BUILT):
	@VB_BUILD_JOBS=$(JOBS) bash scripts/run_test.sh --build-only $(firstword $(TOP_TESTS)) \
	  $(BUILD)/tests/$(firstword $(TOP_TESTS)) $(SEED) > $@.log 2>&1 \
	  && touch $@ || { echo "FAIL tb_top build (log $@.log)"; exit 1; }

$(addprefix $(BUILD)/results/,$(TOP_TESTS)): $(TOP_BUILT)

# One test: build, optional vector generator, run, optional checker
$(BUILD)/results/%:
	@bash scripts/run_test.sh $* $(BUILD)/tests/$* $(SEED) > $(BUILD)/results/$*.log 2>&1; \
	  echo $$? > $@; \
	  if [ "$$(cat $@)" = 0 ]; then echo "PASS $*"; else echo "FAIL $* (log $(BUILD)/results/$*.log)"; fi

test-%:
	@mkdir -p $(BUILD)/results
	@bash scripts/run_test.sh $* $(BUILD)/tests/$* $(SEED)

formal:
	@bash scripts/formal.sh $(BUILD)/formal

sqnr:
	@bash scripts/run_test.sh fft_sqnr $(BUILD)/tests/fft_sqnr $(SEED)

# Top-level runs too long for CI (8K acquisition and occupancy)
long:
	@status=0; for t in $(TOP_LONG_TESTS); do \
	  VB_TEST_TIMEOUT=3600 bash scripts/run_test.sh $$t $(BUILD)/tests/$$t $(SEED) || status=1; \
	done; exit $$status

# Float-model bounds over the random channel set, outside CI (FLOAT_SET_TESTS in
# dv/top/tests.mk), FLOAT_SET_JOBS runs at a time. FLOAT_SET_KEEP=1 keeps the runs
# made since the last build, and float-set-report judges the finished runs without
# running any.
.PHONY: float-set float-set-report
FLOAT_SET_JOBS ?= 2
float-set:
	@$(PYTHON) dv/py/float_set.py --build $(BUILD) --jobs $(FLOAT_SET_JOBS) --seed $(SEED) \
	  --known "$(KNOWN_FAIL)" $(if $(FLOAT_SET_KEEP),--keep) $(FLOAT_SET_TESTS)

float-set-report:
	@$(PYTHON) dv/py/float_set.py --build $(BUILD) --report --known "$(KNOWN_FAIL)" \
	  $(FLOAT_SET_TESTS)

# synth takes the full one-branch vb_top, BLOCK=units every unit, BLOCK=vb_<unit> one
synth:
	@bash syn/run.sh synth $(BUILD)/syn $(BLOCK)

pnr:
	@bash syn/run.sh pnr $(BUILD)/pnr $(BLOCK)

# Netlists in Icarus from unknown state, outside CI because they need the flow's results:
# the one-branch vb_top from make synth, or with BLOCK=vb_seq the synthesized and routed
# vb_seq from make pnr BLOCK=vb_seq
NETLIST_BLOCK := $(or $(BLOCK),vb_top)
ifeq ($(NETLIST_BLOCK),vb_seq)
NETLIST_DIR := $(BUILD)/pnr/vb_seq/results/asap7/vb_seq/base
NETLISTS ?= $(NETLIST_DIR)/1_2_yosys.v $(NETLIST_DIR)/6_final.v
else
NETLISTS ?= $(BUILD)/syn/$(NETLIST_BLOCK)/results/asap7/$(NETLIST_BLOCK)/base/1_2_yosys.v
endif

netlist:
	@bash dv/netlist/run.sh $(NETLIST_BLOCK) $(BUILD)/netlist $(NETLISTS)

mutants:
	@bash scripts/mutants.sh run $(BUILD)/mutants

clean:
	rm -rf $(BUILD)
