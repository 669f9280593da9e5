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
SYN_UNITS    := fl_rx fl_adm fl_mem fl_deq fl_spray fl_frx fl_reseq fl_egq fl_credit fl_csr fl_gate
SYN_LIST     ?= $(FULL_LIST)

# One run of the script for a top; the SDC cuts the unbuffered reset pins.
# Arguments: top, output folder, file list, and 1 for a netlist for layout.
define syn_run
	@mkdir -p $(2)
	SYN_TOP=$(1) SYN_FILE_LIST=$(3) SYN_SDC=$(SYN_SDC) SYN_OUT=$(2) \
	SYN_LIB_DIR=$(SYN_LIB_DIR) SYN_LEF_DIR=$(SYN_LEF_DIR) SYN_DEFINES=FL_MACROS \
	SYN_MACROS="$(SYN_MACROS)" SYN_THREADS=$(SYN_THREADS) SYN_EFFORT=$(SYN_EFFORT) \
	SYN_LAYOUT=$(4) FL_DATA_PINS_ONLY=1 $(GATESYN) tools/synth.tcl > $(2)/$(1).log 2>&1 \
	    || { tail -n 40 $(2)/$(1).log; exit 1; }
	@grep -E '^(ERROR|Warning)|FLOW-04[0-2]' $(2)/$(1).log || true
endef

# make synth: the whole design; make synth TOP=fl_egq: one unit of it;
# make synth-units: every unit in turn, from the same list and constraints
.PHONY: synth synth-units
synth:
	$(call syn_run,$(TOP),$(SYN_DIR),$(SYN_LIST),0)
	python3 syn/timing_report.py $(SYN_DIR)/$(TOP).timing.rpt

synth-units:
	@failed=""; for unit in $(SYN_UNITS); do \
	    $(MAKE) --no-print-directory synth TOP=$$unit || failed="$$failed $$unit"; \
	done; \
	python3 syn/timing_report.py $(foreach u,$(SYN_UNITS),$(SYN_DIR)/$(u).timing.rpt); \
	if [ -n "$$failed" ]; then echo "synthesis failed:$$failed"; exit 1; fi

# ============================================================================
# Layout of each unit at the reduced sizes
# ============================================================================

LAYPNR      ?= $(shell command -v laypnr)
EQCHECK     ?= eqcheck
PNR_DIR     := $(BUILD)/pnr
PNR_UNITS   ?= fl_gate fl_csr fl_frx fl_spray fl_rx fl_mem fl_deq fl_adm fl_reseq fl_credit fl_egq
PNR_CORES   ?= $(SYN_THREADS)
PNR_LIST    ?= $(REDUCED_LIST)
PNR_LOCK    ?=
PNR_LOCK_AT ?= 20000
EQ_WALL     ?= 3600
EQ_LIBS     = $(wildcard $(SYN_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*)

pnr_unit_dir = $(abspath $(PNR_DIR)/$(UNIT))
pnr_flow     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(CURDIR)/pnr/config.mk DESIGN_NAME=$(UNIT) \
               WORK_HOME=$(pnr_unit_dir)/flow OPENROAD_EXE=$(LAYPNR) NUM_CORES=$(PNR_CORES) \
               SYNTH_NETLIST_FILES=$(pnr_unit_dir)/syn/$(UNIT).v \
               POST_FINAL_REPORT_TCL=$(CURDIR)/pnr/corner_report.tcl

# make pnr: every unit in turn; make pnr-unit UNIT=fl_csr: one of them
.PHONY: pnr pnr-unit pnr-syn pnr-layout pnr-eq
pnr:
	@failed=""; for unit in $(PNR_UNITS); do \
	    $(MAKE) --no-print-directory pnr-unit UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	python3 pnr/layout_report.py $(foreach u,$(PNR_UNITS),$(PNR_DIR)/$(u)); \
	if [ -n "$$failed" ]; then echo "layout failed:$$failed"; exit 1; fi

pnr-unit:
	@if [ -z "$(UNIT)" ]; then echo "UNIT must name a unit"; exit 1; fi
	$(MAKE) --no-print-directory pnr-syn
	$(MAKE) --no-print-directory pnr-layout
	$(MAKE) --no-print-directory pnr-eq
	python3 pnr/layout_report.py $(PNR_DIR)/$(UNIT)

# Netlist, reference and stages for the equivalence check
pnr-syn:
	rm -rf $(PNR_DIR)/$(UNIT)/syn
	$(call syn_run,$(UNIT),$(PNR_DIR)/$(UNIT)/syn,$(PNR_LIST),1)

# The flow copies the netlist and runs from the floorplan to the final
# report. Blocks past PNR_LOCK_AT cells wait for PNR_LOCK, if one is named,
# here and in the equivalence check.
pnr-layout:
	rm -rf $(PNR_DIR)/$(UNIT)/flow
	@mkdir -p $(PNR_DIR)/$(UNIT)/flow
	@cells=$$(awk '$$1 == "cells" {print $$2; exit}' $(PNR_DIR)/$(UNIT)/syn/$(UNIT).timing.rpt); \
	macros=$$({ grep -o -w -E 'fake(ram7|regfile)_[0-9x]+' $(PNR_DIR)/$(UNIT)/syn/$(UNIT).v || true; } | sort -u | xargs); \
	lock=""; if [ -n "$(PNR_LOCK)" ] && [ "$$cells" -gt $(PNR_LOCK_AT) ]; then lock="flock $(PNR_LOCK)"; fi; \
	echo "$(UNIT): $$cells cells, macros: $${macros:-none}"; \
	cd $(PNR_DIR)/$(UNIT)/flow && TMPDIR=/tmp $$lock $(pnr_flow) \
	    PNR_MACROS="$$macros" finish > flow.log 2>&1 || { tail -n 30 flow.log; exit 1; }

# The routed netlist against the source; the checker refuses inputs in its
# own folder, so they are copied one folder below it
pnr-eq:
	rm -rf $(PNR_DIR)/$(UNIT)/eq
	@mkdir -p $(PNR_DIR)/$(UNIT)/eq/in
	@syn=$(PNR_DIR)/$(UNIT)/syn; in=$(PNR_DIR)/$(UNIT)/eq/in; \
	cp $$syn/$(UNIT).ref.v $$syn/$(UNIT).ref.v.boxes $$in/; \
	cp -r $$syn/$(UNIT).stages $$in/stages; \
	cp $(PNR_DIR)/$(UNIT)/flow/results/asap7/$(UNIT)/base/6_final.v $$in/$(UNIT).routed.v; \
	macros=$$({ grep -o -w -E 'fake(ram7|regfile)_[0-9x]+' $$in/$(UNIT).routed.v || true; } | sort -u | xargs); \
	libs="$(EQ_LIBS)"; for macro in $$macros; do libs="$$libs $(SYN_LIB_DIR)/$$macro.lib"; done; \
	{ echo "input_paths:"; \
	  echo "  - ['in/$(UNIT).ref.v', 'in/$(UNIT).ref.v.boxes']"; \
	  echo "  - ['in/$(UNIT).routed.v', 'in/$(UNIT).ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(UNIT)'"; \
	  echo "verilog_design2_top: '$(UNIT)'"; \
	  echo "liberty_files: [$$(for lib in $$libs; do printf "'%s', " $$lib; done | sed 's/, $$//')]"; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(EQ_WALL)"; \
	  echo "report_json: 'report.json'"; } > $(PNR_DIR)/$(UNIT)/eq/job.yaml
	@cells=$$(awk '$$1 == "cells" {print $$2; exit}' $(PNR_DIR)/$(UNIT)/syn/$(UNIT).timing.rpt); \
	lock=""; if [ -n "$(PNR_LOCK)" ] && [ "$$cells" -gt $(PNR_LOCK_AT) ]; then lock="flock $(PNR_LOCK)"; fi; \
	cd $(PNR_DIR)/$(UNIT)/eq && rc=0; $$lock $(EQCHECK) --config job.yaml > eq.log 2>&1 || rc=$$?; \
	if [ $$rc -eq 0 ]; then echo "equivalence proved" > result.txt; \
	else echo "equivalence not proved (exit $$rc)" > result.txt; fi; \
	grep -E 'Verdict' eq.log || tail -n 5 eq.log; cat result.txt

include tools/gls.mk
