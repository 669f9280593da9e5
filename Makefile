# ============================================================================
# Makefile : simulation, lint and check entry points
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

# ----------------------------------------------------------------------------
# Settings
# ----------------------------------------------------------------------------

BUILD       ?= build
TOP         ?= fl_fic
UNIT        ?=
TEST        ?=
SEED        ?= 1
ARGS        ?=
THREADS     ?= 1
VJOBS       ?= 0
LOG         ?=

VERILATOR   ?= verilator
SLANG       ?= slang
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_LINT   ?= verible-verilog-lint

# Compiler cache for the simulator's C++: benches share the runtime library,
# and a mutant copy recompiles only the module it changes
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE         ?= ccache
export CCACHE_BASEDIR   ?= $(CURDIR)
export CCACHE_NOHASHDIR ?= true
export CCACHE_DIR       ?= $(CURDIR)/$(BUILD)/ccache
endif

FULL_LIST    := rtl/fl_fic.f
REDUCED_LIST := rtl/fl_fic_reduced.f
WAIVERS      := rtl/lint_waivers.vlt
STYLE_RULES  := rtl/verible_lint.rules
RTL_FILES    := $(sort $(shell find rtl -name '*.sv' 2>/dev/null))

# Simulation builds: assertions on, random initial state, no host tuning
SIM_FLAGS := --binary --assert --timing --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style \
             --x-assign unique --x-initial unique -j $(VJOBS) -CFLAGS -O2 \
             -MAKEFLAGS OPT_FAST=-O2 $(WAIVERS)
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

# Coverage builds count lines, branches and cover points of every run, and
# write their data also when a run stops on an error
COVERAGE      ?=
COVERAGE_STOP := -CFLAGS -DVL_USER_STOP dv/sim/coverage_stop.cpp
ifneq ($(COVERAGE),)
SIM_FLAGS += --coverage-line --coverage-user $(COVERAGE_STOP)
RUN_FLAGS += +verilator+coverage+file+$(if $(LOG),$(LOG),$(BUILD)/seed$(SEED)).dat
endif

# Every simulation source; a change anywhere rebuilds the benches
SIM_SOURCES := $(shell find rtl dv/unit dv/top dv/model dv/sim -type f 2>/dev/null) Makefile

# ----------------------------------------------------------------------------
# Unit testbenches
# ----------------------------------------------------------------------------

UNIT_DIR  := $(BUILD)/unit/$(UNIT)
UNIT_BIN  := $(UNIT_DIR)/Vtb_$(UNIT)
UNIT_RTL  := $(wildcard rtl/$(UNIT)/$(UNIT).f)
UNIT_LOG  := $(if $(LOG),$(LOG),$(UNIT_DIR)/seed$(SEED).log)

# A bench passes when it exits 0 and its last line of its own is PASS
# (lines from the simulator's run report start with "- ")
define run_bench
	@mkdir -p $(dir $(2))
	@rc=0; $(1) > $(2) 2>&1 || rc=$$?; cat $(2); \
	if [ $$rc -ne 0 ]; then echo "exit code $$rc"; exit 1; fi; \
	last=$$(grep -v '^- ' $(2) | sed '/^\s*$$/d' | tail -n 1); \
	if [ "$$last" != PASS ]; then echo "last line is not PASS"; exit 1; fi
endef

.PHONY: unit unit-build unit-run
unit: unit-build
	$(MAKE) --no-print-directory unit-run

unit-build: | check-unit
	@$(MAKE) --no-print-directory $(UNIT_BIN)

unit-run: | check-unit
	$(call run_bench,$(UNIT_BIN) +seed=$(SEED) $(RUN_FLAGS) $(ARGS),$(UNIT_LOG))

# The lock keeps two builds of one bench from overlapping. The precompiled
# headers (about 170 MB a bench) are removed once the bench is linked.
$(BUILD)/unit/%: $(SIM_SOURCES)
	@mkdir -p $(UNIT_DIR)
	flock $(UNIT_DIR).lock $(VERILATOR) $(SIM_FLAGS) --threads $(THREADS) -Mdir $(UNIT_DIR) \
	    -f rtl/common.f $(if $(UNIT_RTL),-f $(UNIT_RTL)) -f dv/unit/$(UNIT)/files.f \
	    --top tb_$(UNIT)
	@rm -f $(UNIT_DIR)/*.gch

.PHONY: check-unit
check-unit:
	@if [ -z "$(UNIT)" ] || [ ! -f dv/unit/$(UNIT)/files.f ]; then \
	    echo "UNIT must name a folder of dv/unit with a files.f"; exit 1; fi

# ----------------------------------------------------------------------------
# Top-level testbench (one binary per FIC count, see dv/top/top.mk)
# ----------------------------------------------------------------------------

include dv/top/top.mk

.PHONY: test targets top-build top-run
ifeq ($(TEST),)
test:
	dv/run_suite.sh dv/tests.list
else
test: top_run
endif

# The full-length target runs, outside CI: a missed target fails
targets:
	KNOWN=/dev/null SUITE_OUT=$(BUILD)/targets TEST_TIMEOUT=7200 dv/run_suite.sh dv/targets.list

top-build: top_build
top-run: top_run

# ----------------------------------------------------------------------------
# Lint of both shipped builds, and the format and style of every RTL file
# ----------------------------------------------------------------------------

# The top-level bench's SystemVerilog, for slang's stricter rules
TB_SV_FILES := $(filter %.sv,$(shell cat dv/top/files.f))

.PHONY: lint lint-style
lint: lint-style
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(FULL_LIST) --top $(TOP)
	$(VERILATOR) --lint-only -Wall $(WAIVERS) -f $(REDUCED_LIST) --top $(TOP)
	$(SLANG) -q -Werror -f $(FULL_LIST) --top $(TOP)
	$(SLANG) -q -Werror -f $(REDUCED_LIST) --top $(TOP)
	$(SLANG) -q -Werror $(TB_SV_FILES) -f $(FULL_LIST) --top tb_fic

# The formatter takes one file at a time in its check mode
lint-style:
	@unformatted=""; \
	for file in $(RTL_FILES); do \
	    $(VERIBLE_FORMAT) --verify "$$file" > /dev/null 2>&1 || unformatted="$$unformatted $$file"; \
	done; \
	if [ -n "$$unformatted" ]; then echo "not in formatter output:$$unformatted"; exit 1; fi
	@echo "style lint of $(words $(RTL_FILES)) RTL files with $(STYLE_RULES)"
	@$(VERIBLE_LINT) --rules_config $(STYLE_RULES) $(RTL_FILES)

# ----------------------------------------------------------------------------
# Coverage of the suite
# ----------------------------------------------------------------------------

.PHONY: coverage
coverage:
	dv/coverage.sh

# ----------------------------------------------------------------------------
# Proofs, protocol models and mutants
# ----------------------------------------------------------------------------

.PHONY: formal model mutants mutants-ci
formal:
	@proofs=$$(ls formal/*/*.sby 2>/dev/null || true); \
	if [ -z "$$proofs" ]; then echo "no proofs under formal/"; exit 1; fi; \
	mkdir -p $(BUILD)/formal; failed=""; \
	for proof in $$proofs; do \
	    name=$$(basename $$proof .sby); \
	    echo "proof $$name"; \
	    ( cd $$(dirname $$proof) && TMPDIR=/tmp sby -f --prefix $(CURDIR)/$(BUILD)/formal/$$name $$name.sby ) \
	        > $(BUILD)/formal/$$name.log 2>&1 || failed="$$failed $$name"; \
	    grep -h ' DONE ' $(BUILD)/formal/$$name.log || true; \
	done; \
	if [ -n "$$failed" ]; then echo "not proved:$$failed"; exit 1; fi

model:
	formal/protocol/run.sh

mutants:
	dv/mutants/run.sh all

mutants-ci:
	dv/mutants/run.sh landed

# ----------------------------------------------------------------------------
# Synthesis-side checks
# ----------------------------------------------------------------------------

include tools/tools.mk

# ----------------------------------------------------------------------------
# Housekeeping
# ----------------------------------------------------------------------------

.PHONY: help clean
help:
	@echo "make unit UNIT=fl_rx SEED=1 ARGS=...   one unit testbench"
	@echo "make test [TEST=uniform SEED=3 ARGS=...] the suite, or one top-level test"
	@echo "make lint | elab | formal | model | mutants | mutants-ci"
	@echo "make synth [TOP=fl_egq] | synth-units | pnr | pnr-unit UNIT=fl_csr | gls | gls-run | gls-rtl"
	@echo "make coverage                          the suite with line and branch coverage"
	@echo "make targets                           the full-length rate and share runs"

clean:
	rm -rf $(BUILD)
