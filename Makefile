# ============================================================================
# Makefile
# Lint, test, elaboration and synthesis of Gilleleje-PSK
# ============================================================================

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
JOBS ?= $(shell nproc)

TOP ?= glj_top
TOP_FLIST ?= rtl/glj_top.f
WAIVERS := rtl/lint_waivers.vlt
MACRO_FLIST := rtl/macros/macros.f

# Shipped builds and their parameter overrides
BUILDS := default acq0_fll0
BUILD_PARAMS_default :=
BUILD_PARAMS_acq0_fll0 := ACQ_EN=0 FLL_EN=0

.PHONY: help ci lint test coverage elab synth clean

help:
	@echo "make lint          Verilator and slang lint, every shipped build"
	@echo "make test          every unit and top test, summary in build/test/summary.txt"
	@echo "make test-NAME     one test, for example test-common_fifo"
	@echo "make coverage      line, branch and cover point figures of the last make test"
	@echo "make elab          Yosys structural checks, every shipped build"
	@echo "make synth         OpenROAD synthesis and floorplan, every shipped build"
	@echo "make formal        SymbiYosys proofs of the FIFO, head, jump arbiter and record path"
	@echo "make xstart        Icarus run of glj_top from unknown state through reset"
	@echo "make gls           top-level test on each synthesized netlist in Verilator"
	@echo "make xstart-netlist  the X-start run on each synthesized netlist in Icarus"
	@echo "make xstart-netlist-jump  the same for the glj_jump netlist of make pnr-jump"
	@echo "make mutants       planted-fault runs of dv/mutants/mutants.tsv"
	@echo "make mutants-eqy   eqy proofs of the mutants judged equivalent"
	@echo "make pnr           OpenROAD layout of each unit through detailed route, then its table"
	@echo "make pnr-report-check  cases of the layout report reader"
	@echo "make chan-state    per-channel flops against the reset state table"
	@echo "make chan-state-check  cases of the channel state check"
	@echo "make ci            lint, test, coverage, elab, chan-state(-check), pnr-report-check, formal, xstart and mutants"

ci:
	$(MAKE) lint
	$(MAKE) test
	$(MAKE) coverage
	$(MAKE) elab
	$(MAKE) chan-state
	$(MAKE) chan-state-check
	$(MAKE) pnr-report-check
	$(MAKE) formal
	$(MAKE) xstart
	$(MAKE) mutants

clean:
	rm -rf build/lint build/test build/coverage build/elab build/synth build/formal build/mutants
	rm -rf build/chan_state

# ============================================================================
# Lint
# ============================================================================

lint:
	@TOP=$(TOP) TOP_FLIST=$(TOP_FLIST) scripts/lint.sh

# ============================================================================
# Tests
# ============================================================================

# A test directory holds either a test.mk fragment or tb_<dir>.sv with
# files.f. A fragment appends its test names to TESTS and may set, per test,
# NAME_TOP, NAME_FILES (.f lists and sources), NAME_FLAGS (Verilator options
# such as -D and -G), NAME_SEED, NAME_ARGS (plusargs) and NAME_TIMEOUT.
# A test named in NO_COVERAGE_TESTS is built without coverage.
TESTS :=
NO_COVERAGE_TESTS :=
TEST_DIRS := $(patsubst %/,%,$(sort $(dir $(wildcard \
  dv/unit/*/test.mk dv/unit/*/files.f dv/top/test.mk dv/top/files.f \
  dv/top/*/test.mk dv/top/*/files.f))))

define default_test
ifeq ($$(wildcard $(1)/test.mk),)
ifneq ($$(wildcard $(1)/tb_$(notdir $(1)).sv),)
TESTS += $(notdir $(1))
$(notdir $(1))_TOP := tb_$(notdir $(1))
$(notdir $(1))_FILES := $(1)/files.f $(1)/tb_$(notdir $(1)).sv
endif
endif
endef

$(foreach dir,$(TEST_DIRS),$(eval $(call default_test,$(dir))))
include $(wildcard $(addsuffix /test.mk,$(TEST_DIRS)))

KNOWN_FAILURES ?= dv/known_failures.txt
TEST_SEED ?= 1
TEST_TIMEOUT ?= 900
TEST_ROOT ?= build/test

VERILATOR_TEST_FLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR \
  --x-assign unique --x-initial unique --timescale 1ns/1ps -j 0 $(WAIVERS)

# Line, branch and cover property counts, one coverage.dat per test
COVERAGE ?= 1
COVERAGE_FLAGS := --coverage-line --coverage-user
ifeq ($(COVERAGE),1)
coverage_flags = $(if $(filter $(1),$(NO_COVERAGE_TESTS)),,$(COVERAGE_FLAGS))
coverage_args = $(if $(filter $(1),$(NO_COVERAGE_TESTS)),,+verilator+coverage+file+$(TEST_ROOT)/$(1)/coverage.dat)
endif

test_file_args = $(foreach file,$(1),$(if $(filter %.f,$(file)),-f $(file),$(file)))

# Command for one test, with its own seed, flags and plusargs
define test_command
rm -f $(TEST_ROOT)/$(1)/coverage.dat; \
scripts/run_test.sh $(1) $(or $($(1)_TOP),tb_$(1)) $(or $($(1)_SEED),$(TEST_SEED)) \
  $(or $($(1)_TIMEOUT),$(TEST_TIMEOUT)) $(TEST_ROOT)/$(1) -- $(VERILATOR_TEST_FLAGS) $(call coverage_flags,$(1)) \
  $(call test_file_args,$($(1)_FILES)) $($(1)_FLAGS) -- $($(1)_ARGS) $(call coverage_args,$(1))
endef

TEST_RESULTS := $(addprefix test-result-,$(TESTS))

.PHONY: $(TEST_RESULTS)
$(TEST_RESULTS): test-result-%:
	@$(call test_command,$*) > /dev/null

test:
	@mkdir -p $(TEST_ROOT)
	@rm -f $(TEST_ROOT)/summary.txt
	@$(MAKE) --no-print-directory -j$(JOBS) $(TEST_RESULTS)
	@scripts/test_summary.sh $(TEST_ROOT) $(KNOWN_FAILURES) $(TEST_ROOT)/summary.txt $(TESTS)

test-%:
	@$(if $(filter $*,$(TESTS)),,echo "no test named $*"; exit 1)
	@$(call test_command,$*)
	@grep -q '^PASS ' $(TEST_ROOT)/$*/result

# ============================================================================
# Coverage
# ============================================================================

COVERAGE_ROOT ?= build/coverage

# Merges the coverage.dat files of the last make test, which must have run
# with COVERAGE=1
coverage:
	@scripts/coverage.py --tests-root $(TEST_ROOT) --out $(COVERAGE_ROOT) \
	  --config dv/coverage $(filter-out $(NO_COVERAGE_TESTS),$(TESTS))

# ============================================================================
# Elaboration checks
# ============================================================================

ELAB_ROOT := build/elab

# Yosys run for one build, without and with macro mapping
define elab_rules
.PHONY: elab-$(1)
elab-$(1):
	@mkdir -p $(ELAB_ROOT)
	@for macros in 0 1; do \
	  log=$(ELAB_ROOT)/$(1)_macros$$$$macros.log; \
	  if TMPDIR=/tmp ELAB_FLIST=$(TOP_FLIST) ELAB_TOP=$(TOP) ELAB_MACROS=$$$$macros \
	    ELAB_PARAMS="$(BUILD_PARAMS_$(1))" yosys -q -l $$$$log -c scripts/elab.tcl > /dev/null 2>&1; then \
	    echo "ok    elab $(1) macros=$$$$macros"; \
	  else \
	    echo "FAIL  elab $(1) macros=$$$$macros (log: $$$$log)"; \
	    grep -E '^(ERROR|Warning)' $$$$log | head -n 20 | sed 's/^/      /'; \
	    exit 1; \
	  fi; \
	done
endef

$(foreach build,$(BUILDS),$(eval $(call elab_rules,$(build))))

elab:
	@$(MAKE) --no-print-directory $(addprefix elab-,$(BUILDS))

# ============================================================================
# Channel state check
# ============================================================================

CHAN_STATE_ROOT := build/chan_state

.PHONY: chan-state chan-state-check

# Per-channel flops of every shipped build against dv/chan_state
chan-state:
	@python3 scripts/chan_state.py --flist $(TOP_FLIST) --top $(TOP) --work $(CHAN_STATE_ROOT) \
	  $(foreach build,$(BUILDS),--build "$(build)=$(BUILD_PARAMS_$(build))")

# The check against good and broken cases
chan-state-check:
	@python3 dv/chan_state/chan_state_check.py

# ============================================================================
# Synthesis and floorplan
# ============================================================================

FLOW_HOME ?= /opt/orfs/flow
SYNTH_ROOT := build/synth
SYNTH_TOP ?= $(TOP)
SYNTH_FLIST ?= $(TOP_FLIST)

# Flow steps and report for one build
define synth_rules
SYNTH_FLOW_$(1) = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(ROOT)/syn/config.mk FLOW_HOME=$(FLOW_HOME) \
  WORK_HOME=$(ROOT)/$(SYNTH_ROOT)/$(1) GLJ_TOP=$(SYNTH_TOP) \
  GLJ_FLIST=$(ROOT)/$(SYNTH_FLIST) GLJ_PARAMS="$(BUILD_PARAMS_$(1))"

.PHONY: synth-$(1)
synth-$(1):
	@mkdir -p $(SYNTH_ROOT)/$(1)
	@echo "synth: $(1), log $(SYNTH_ROOT)/$(1)/flow.log"
	@TMPDIR=/tmp $$(SYNTH_FLOW_$(1)) synth floorplan > $(SYNTH_ROOT)/$(1)/flow.log 2>&1 \
	  || { tail -n 40 $(SYNTH_ROOT)/$(1)/flow.log; exit 1; }
	@scripts/clock_period_check.sh $(SYNTH_ROOT)/$(1)/results/asap7/$(SYNTH_TOP)/base/clock_period.txt
	@rm -f $(SYNTH_ROOT)/$(1)/report.txt; status=0; \
	  TMPDIR=/tmp $$(SYNTH_FLOW_$(1)) RUN_SCRIPT=$(ROOT)/scripts/synth_report.tcl \
	  GLJ_REPORT=$(ROOT)/$(SYNTH_ROOT)/$(1)/report.txt run > $(SYNTH_ROOT)/$(1)/report.log 2>&1 \
	  || status=1; \
	  if [ -f $(SYNTH_ROOT)/$(1)/report.txt ]; then cat $(SYNTH_ROOT)/$(1)/report.txt; fi; \
	  if [ $$$$status -ne 0 ]; then tail -n 20 $(SYNTH_ROOT)/$(1)/report.log; exit 1; fi
endef

$(foreach build,$(BUILDS),$(eval $(call synth_rules,$(build))))

synth:
	@$(MAKE) --no-print-directory $(addprefix synth-,$(BUILDS))

# ============================================================================
# Mutants
# ============================================================================

.PHONY: mutants
mutants:
	@scripts/mutants_run.sh

# ============================================================================
# Accuracy runs, outside make ci
# ============================================================================

include dv/accuracy/accuracy.mk
include dv/acquisition/acquisition.mk

# ============================================================================
# Formal proofs and the X-start run
# ============================================================================

include formal/formal.mk
include formal/eqy/eqy.mk
include syn/pnr.mk

# ============================================================================
# Netlist simulation
# ============================================================================

include dv/gls/gls.mk
