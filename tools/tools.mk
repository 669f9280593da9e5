# ============================================================================
# tools.mk : synthesis lint of the shipped builds
# ============================================================================

GATESYN   ?= gatesyn
ELAB_DIR  := $(BUILD)/elab
ELAB_OPTS := --rules chip --no-latches

# Warnings that fail the check: SV-276 is a read that can pass the end of an
# array, which simulates as x but gives any value in the netlist
ELAB_FATAL := SV-276

# Refuses latches, combinational loops, undriven and multiply driven nets.
# A missing top module is refused too, so the check cannot pass unread.
define elab_run
	$(GATESYN) lint --top $(TOP) $(ELAB_OPTS) -f $(1) > $(2) 2>&1 || { cat $(2); exit 1; }
	@grep -v '^Note' $(2) || true
	@if grep -E '^Warning: \[($(subst $(space),|,$(ELAB_FATAL)))\]' $(2) > /dev/null; then \
	    echo "elab: fatal warnings in $(2)"; exit 1; fi
endef

space := $(empty) $(empty)

.PHONY: elab
elab:
	@mkdir -p $(ELAB_DIR)
	$(call elab_run,$(FULL_LIST),$(ELAB_DIR)/$(TOP).log)
	$(call elab_run,$(REDUCED_LIST),$(ELAB_DIR)/$(TOP)_reduced.log)

include tools/formal_sim.mk

# ============================================================================
# Synthesis at the slow corner
# ============================================================================

SYN_DIR      := $(BUILD)/synth
SYN_SDC      ?= syn/fl_fic.sdc
SYN_EFFORT   ?= medium
SYN_THREADS  ?= $(if $(filter-out 0,$(VJOBS)),$(VJOBS),2)
SYN_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_LEF_DIR  ?= $(FLOW_HOME)/platforms/asap7/lef
SYN_MACROS   := fakeram7_256x256 fakeram7_64x256 fakeram7_2048x39 fakeram7_128x64 \
                fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SYN_UNITS    := fl_rx fl_adm fl_mem fl_deq fl_spray fl_frx fl_reseq fl_egq fl_credit fl_csr
SYN_LIST     ?= $(FULL_LIST)

# One run of the script for a top; the SDC cuts the unbuffered reset pins
define syn_run
	@mkdir -p $(SYN_DIR)
	SYN_TOP=$(1) SYN_FILE_LIST=$(SYN_LIST) SYN_SDC=$(SYN_SDC) SYN_OUT=$(SYN_DIR) \
	SYN_LIB_DIR=$(SYN_LIB_DIR) SYN_LEF_DIR=$(SYN_LEF_DIR) SYN_DEFINES=FL_MACROS \
	SYN_MACROS="$(SYN_MACROS)" SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	FL_DATA_PINS_ONLY=1 $(GATESYN) tools/synth.tcl > $(SYN_DIR)/$(1).log 2>&1 \
	    || { tail -n 40 $(SYN_DIR)/$(1).log; exit 1; }
	@grep -E '^(ERROR|Warning)|FLOW-04[0-2]' $(SYN_DIR)/$(1).log || true
endef

# make synth: the whole design; make synth TOP=fl_egq: one unit of it;
# make synth-units: every unit in turn, from the same list and constraints
.PHONY: synth synth-units
synth:
	$(call syn_run,$(TOP))
	python3 syn/timing_report.py $(SYN_DIR)/$(TOP).timing.rpt

synth-units:
	@failed=""; for unit in $(SYN_UNITS); do \
	    $(MAKE) --no-print-directory synth TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	python3 syn/timing_report.py $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u).timing.rpt); \
	if [ -n "$$failed" ]; then echo "synthesis failed:$$failed"; exit 1; fi
