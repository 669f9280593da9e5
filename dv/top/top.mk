# ============================================================================
# top.mk : build and run the top-level testbench
# ============================================================================

# Verilator fixes the FIC count at build time, so each count gets its own
# binary under $(BUILD)/top_f<N>/, picked from +fics= in ARGS.
TOP_FICS    := $(or $(patsubst +fics=%,%,$(lastword $(filter +fics=%,$(ARGS)))),4)
TOP_DIR     := $(BUILD)/top_f$(TOP_FICS)
TOP_BIN     := $(TOP_DIR)/Vtb_fic
TOP_RTL     ?= rtl/fl_fic.f
TOP_THREADS ?= 2
TOP_DEPS    := $(shell find rtl dv/top dv/model -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' -o -name '*.h' 2>/dev/null)

TOP_VFLAGS  := --binary --assert --timing -O2 -j $(VJOBS) --threads $(TOP_THREADS) \
               -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
               --top-module tb_fic -GFICS=$(TOP_FICS) \
               -CFLAGS "-O2 -I$(CURDIR)/dv/model"

.PHONY: top_build top_run

$(TOP_BIN): $(TOP_DEPS) dv/top/top.mk
	@mkdir -p $(TOP_DIR)
	verilator $(TOP_VFLAGS) -f $(TOP_RTL) -f dv/top/files.f --Mdir $(TOP_DIR) -o Vtb_fic > $(TOP_DIR)/build.log 2>&1 \
	  || (tail -40 $(TOP_DIR)/build.log; exit 1)

top_build: $(TOP_BIN)

# make test TEST=uniform SEED=3 ARGS="+fics=4 +load=1.0"
top_run: $(TOP_BIN)
	$(TOP_BIN) +verilator+quiet +test=$(TEST) +seed=$(or $(SEED),1) $(ARGS)
