# ============================================================================
# gls.mk : gate-level simulation of the reduced build
# ============================================================================

GLS_DIR      := $(BUILD)/gls
GLS_COMMIT   ?= HEAD
GLS_SRC      := $(abspath $(GLS_DIR)/src)
GLS_TEST     ?= smoke
GLS_ARGS     ?= +fics=1
GLS_FICS     ?= 1
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_NETLIST  ?= $(abspath $(GLS_DIR)/syn/fl_fic.v)
GLS_LIMIT    ?= 14400

# Folders of the commit that the netlist and the testbench are built from
GLS_TREE     := rtl syn tools dv/top dv/model

# make gls exports GLS_COMMIT, synthesizes the whole reduced build from that
# copy as make synth does, and runs the top-level testbench of the same copy
# on the netlist. make gls-run reuses the copy and the netlist.
.PHONY: gls gls-src gls-syn gls-run
gls:
	$(MAKE) --no-print-directory gls-src
	$(MAKE) --no-print-directory gls-syn
	$(MAKE) --no-print-directory gls-run

# Changes not yet committed are left out of the copy, and named so that a
# run is never taken for one of the working tree
gls-src:
	rm -rf $(GLS_SRC)
	@mkdir -p $(GLS_SRC)
	git archive --format=tar $(GLS_COMMIT) $(GLS_TREE) | tar -x -C $(GLS_SRC)
	@git rev-parse --verify $(GLS_COMMIT)^{commit} > $(GLS_SRC)/commit
	@echo "gate-level sources from commit $$(cat $(GLS_SRC)/commit)"
	@dirty=$$(git status --porcelain -- $(GLS_TREE)); \
	if [ -n "$$dirty" ]; then echo "not in the copy (uncommitted):"; echo "$$dirty"; fi

gls-syn:
	@if [ ! -f $(GLS_SRC)/commit ]; then echo "no source copy in $(GLS_SRC), run make gls-src"; exit 1; fi
	rm -rf $(GLS_DIR)/syn
	@mkdir -p $(GLS_DIR)/syn
	cd $(GLS_SRC) && SYN_TOP=fl_fic SYN_FILE_LIST=rtl/fl_fic_reduced.f SYN_SDC=syn/fl_fic.sdc \
	SYN_OUT=$(abspath $(GLS_DIR)/syn) SYN_LIB_DIR=$(SYN_LIB_DIR) SYN_LEF_DIR=$(SYN_LEF_DIR) \
	SYN_DEFINES=FL_MACROS SYN_MACROS="$(SYN_MACROS)" SYN_THREADS=$(SYN_THREADS) \
	SYN_EFFORT=$(SYN_EFFORT) SYN_LAYOUT=0 FL_DATA_PINS_ONLY=1 \
	/usr/bin/time -f "synthesis %e s, peak %M kB" -o $(abspath $(GLS_DIR)/syn/time.txt) \
	$(GATESYN) tools/synth.tcl > $(abspath $(GLS_DIR)/syn/fl_fic.log) 2>&1 \
	    || { tail -n 40 $(GLS_DIR)/syn/fl_fic.log; exit 1; }
	@cp $(GLS_SRC)/commit $(GLS_DIR)/syn/commit
	@grep -E '^(ERROR|Warning)|FLOW-04[0-2]' $(GLS_DIR)/syn/fl_fic.log || true
	@echo "netlist of commit $$(cat $(GLS_DIR)/syn/commit), $$(awk '$$1 == "cells" {print $$2; exit}' \
	    $(GLS_DIR)/syn/fl_fic.timing.rpt) cells, $$(cat $(GLS_DIR)/syn/time.txt)"

# zlib is loaded for the model's CRC-32
GLS_ZLIB ?= $(firstword $(wildcard /usr/lib/x86_64-linux-gnu/libz.so /lib/x86_64-linux-gnu/libz.so))

# Flops start at x and the cell models run without their timing. The
# testbench comes from the same copy as the netlist. A run passes when poppy
# exits 0, the testbench prints PASS, no error is reported and the netlist
# checker saw clock edges after reset.
gls-run:
	@if [ ! -f $(GLS_NETLIST) ]; then echo "no netlist $(GLS_NETLIST), run make gls-syn"; exit 1; fi
	@if [ ! -f $(GLS_SRC)/commit ] || ! cmp -s $(GLS_SRC)/commit $(GLS_DIR)/syn/commit; then \
	    echo "the source copy and the netlist are not of one commit, run make gls"; exit 1; fi
	@if [ -z "$(GLS_ZLIB)" ]; then echo "zlib not found"; exit 1; fi
	@mkdir -p $(GLS_DIR)/run
	@{ echo "+define+FL_BUILD_REDUCED"; \
	   echo "+define+FL_GATE_LEVEL"; \
	   echo "rtl/pkg/fl_pkg.sv"; \
	   echo "-f rtl/common/macros.f"; \
	   for cells in $(GLS_CELL_DIR)/*_RVT_*.v $(GLS_CELL_DIR)/empty.v; do echo "-v $$cells"; done; \
	   echo "$(GLS_NETLIST)"; \
	   grep -E '\.(sv|c)$$' $(GLS_SRC)/dv/top/files.f; \
	   echo "syn/fl_gls_check.sv"; } > $(GLS_DIR)/run/files.f
	@log=$(abspath $(GLS_DIR)/run/$(GLS_TEST)_seed$(SEED).log); rc=0; \
	echo "gate-level $(GLS_TEST) seed $(SEED) $(GLS_ARGS) on commit $$(cat $(GLS_SRC)/commit), log in $$log"; \
	cd $(GLS_SRC) && /usr/bin/time -f "run %e s, peak %M kB" -o $(abspath $(GLS_DIR)/run/time.txt) \
	timeout $(GLS_LIMIT) $(POPPY) sim -f $(abspath $(GLS_DIR)/run/files.f) --top tb_fic -G FICS=$(GLS_FICS) \
	    -Idv/model -sv_lib $(basename $(GLS_ZLIB)) -nospecify --timescale 1ns/1ps --threads $(SYN_THREADS) \
	    --build-threads $(SYN_THREADS) --seed $(SEED) \
	    +test=$(GLS_TEST) +seed=$(SEED) $(GLS_ARGS) > $$log 2>&1 || rc=$$?; \
	grep -E '^(Scoreboard|netlist control|PASS)' $$log || true; \
	cat $(abspath $(GLS_DIR)/run/time.txt); \
	if [ $$rc -ne 0 ]; then echo "gate-level run failed (exit $$rc)"; grep -m 20 -E 'ERROR|Error|error' $$log; exit 1; fi; \
	if ! grep -q '^PASS' $$log; then echo "gate-level run printed no PASS"; exit 1; fi; \
	if grep -q -E '^(ERROR|Error)' $$log; then echo "gate-level run reported errors"; exit 1; fi; \
	if ! grep -q -E 'in reset and [1-9][0-9]* after it' $$log; then echo "netlist checker saw no edge after reset"; exit 1; fi; \
	echo "gate-level run passed"

# The same testbench on the reduced build's RTL of the working tree, also
# from unknown state, with the RTL's assertions on. It fails on any failed
# assertion, so an unknown that reaches one is found before synthesis.
.PHONY: gls-rtl
gls-rtl:
	@if [ -z "$(GLS_ZLIB)" ]; then echo "zlib not found"; exit 1; fi
	@mkdir -p $(GLS_DIR)/rtl
	@{ echo "-f $(REDUCED_LIST)"; grep -E '\.(sv|c)$$' dv/top/files.f; } > $(GLS_DIR)/rtl/files.f
	@log=$(GLS_DIR)/rtl/$(GLS_TEST)_seed$(SEED).log; rc=0; \
	echo "four-state RTL $(GLS_TEST) seed $(SEED) $(GLS_ARGS), log in $$log"; \
	timeout $(GLS_LIMIT) $(POPPY) sim -f $(GLS_DIR)/rtl/files.f --top tb_fic -G FICS=$(GLS_FICS) \
	    -Idv/model -sv_lib $(basename $(GLS_ZLIB)) --timescale 1ns/1ps --threads $(SYN_THREADS) \
	    --build-threads $(SYN_THREADS) --seed $(SEED) \
	    +test=$(GLS_TEST) +seed=$(SEED) $(GLS_ARGS) > $$log 2>&1 || rc=$$?; \
	grep -E '^(Scoreboard|PASS)' $$log || true; \
	if [ $$rc -ne 0 ]; then echo "four-state RTL run failed (exit $$rc)"; grep -m 20 -A 1 -E '^ERROR' $$log; exit 1; fi; \
	if ! grep -q '^PASS' $$log; then echo "four-state RTL run printed no PASS"; exit 1; fi; \
	if grep -q -E '^(ERROR|Error)' $$log; then echo "four-state RTL run reported errors"; exit 1; fi; \
	echo "four-state RTL run passed"
