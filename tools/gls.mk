# ============================================================================
# gls.mk : gate-level simulation of the reduced build
# ============================================================================

GLS_DIR      := $(BUILD)/gls
GLS_TEST     ?= smoke
GLS_ARGS     ?= +fics=1
GLS_FICS     ?= 1
GLS_CELL_DIR ?= $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_NETLIST  ?= $(GLS_DIR)/syn/fl_fic.v
GLS_LIMIT    ?= 14400

# make gls synthesizes the whole reduced build as make synth does and runs
# the top-level testbench on the netlist. make gls-run reuses the netlist.
.PHONY: gls gls-syn gls-run
gls:
	$(MAKE) --no-print-directory gls-syn
	$(MAKE) --no-print-directory gls-run

gls-syn:
	rm -rf $(GLS_DIR)/syn
	$(call syn_run,fl_fic,$(GLS_DIR)/syn,$(REDUCED_LIST),0)

# The testbench's own sources, without the simulator-specific lines of its
# list. zlib is loaded for the model's CRC-32.
GLS_BENCH := $(shell grep -E '\.(sv|c)$$' dv/top/files.f)
GLS_ZLIB  ?= $(firstword $(wildcard /usr/lib/x86_64-linux-gnu/libz.so /lib/x86_64-linux-gnu/libz.so))

# Flops start at x and the cell models run without their timing. A run
# passes when poppy exits 0, the testbench prints PASS, no error is reported
# and the netlist checker saw clock edges after reset.
gls-run:
	@if [ ! -f $(GLS_NETLIST) ]; then echo "no netlist $(GLS_NETLIST), run make gls-syn"; exit 1; fi
	@if [ -z "$(GLS_ZLIB)" ]; then echo "zlib not found"; exit 1; fi
	@mkdir -p $(GLS_DIR)/run
	@{ echo "+define+FL_BUILD_REDUCED"; \
	   echo "rtl/pkg/fl_pkg.sv"; \
	   echo "-f rtl/common/macros.f"; \
	   for cells in $(GLS_CELL_DIR)/*_RVT_*.v $(GLS_CELL_DIR)/empty.v; do echo "-v $$cells"; done; \
	   echo "$(GLS_NETLIST)"; \
	   for file in $(GLS_BENCH); do echo "$$file"; done; \
	   echo "syn/fl_gls_check.sv"; } > $(GLS_DIR)/run/files.f
	@log=$(GLS_DIR)/run/$(GLS_TEST)_seed$(SEED).log; rc=0; \
	echo "gate-level $(GLS_TEST) seed $(SEED) $(GLS_ARGS), log in $$log"; \
	timeout $(GLS_LIMIT) $(POPPY) sim -f $(GLS_DIR)/run/files.f --top tb_fic -G FICS=$(GLS_FICS) \
	    -Idv/model -sv_lib $(basename $(GLS_ZLIB)) -nospecify --timescale 1ns/1ps --threads $(SYN_THREADS) \
	    --build-threads $(SYN_THREADS) --seed $(SEED) \
	    +test=$(GLS_TEST) +seed=$(SEED) $(GLS_ARGS) > $$log 2>&1 || rc=$$?; \
	grep -E '^(Scoreboard|netlist control|PASS)' $$log || true; \
	if [ $$rc -ne 0 ]; then echo "gate-level run failed (exit $$rc)"; grep -m 20 -E 'ERROR|Error|error' $$log; exit 1; fi; \
	if ! grep -q '^PASS' $$log; then echo "gate-level run printed no PASS"; exit 1; fi; \
	if grep -q -E '^(ERROR|Error)' $$log; then echo "gate-level run reported errors"; exit 1; fi; \
	if ! grep -q -E 'in reset and [1-9][0-9]* after it' $$log; then echo "netlist checker saw no edge after reset"; exit 1; fi; \
	echo "gate-level run passed"
