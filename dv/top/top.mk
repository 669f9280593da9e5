# ============================================================================
# top.mk : build and run the top-level testbench
# ============================================================================

# One binary holds eight FICs and +fics= picks how many run. The clocks of
# the others stay low, so a short run costs little more than a smaller build.
TOP_DIR     := $(BUILD)/top
TOP_BIN     := $(TOP_DIR)/Vtb_fic
TOP_RTL     ?= rtl/fl_fic.f
# A second simulation thread takes verilation of the bench past 20 GB
TOP_THREADS ?= 1
TOP_FICS    := 8
TOP_DEPS    := $(shell find rtl dv/top dv/model -name '*.sv' -o -name '*.svh' -o -name '*.f' -o -name '*.c' -o -name '*.h' 2>/dev/null)

TOP_VFLAGS  := --binary --assert --timing -O2 -j $(VJOBS) --threads $(TOP_THREADS) \
               -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
               --top-module tb_fic -GFICS=$(TOP_FICS) \
               -CFLAGS "-O2 -I$(CURDIR)/dv/model"

.PHONY: top_build top_run

# The suite may ask for the binary from several jobs at once. The lock lets
# one of them build it, and the others find it up to date once they get in.
$(TOP_BIN): $(TOP_DEPS) dv/top/top.mk
	@mkdir -p $(TOP_DIR)
	@flock $(TOP_DIR).lock $(SHELL) -c ' \
	  if [ -x $(TOP_BIN) ] && [ -z "$$(find $^ -newer $(TOP_BIN) 2>/dev/null | head -n 1)" ]; then exit 0; fi; \
	  echo "verilator tb_fic ($(TOP_FICS) FICs) in $(TOP_DIR)"; \
	  verilator $(TOP_VFLAGS) -f $(TOP_RTL) -f dv/top/files.f --Mdir $(TOP_DIR) -o Vtb_fic > $(TOP_DIR)/build.log 2>&1 \
	    || { tail -40 $(TOP_DIR)/build.log; exit 1; }'

top_build: $(TOP_BIN)

# make test TEST=uniform SEED=3 ARGS="+fics=4 +load=1.0"
top_run: $(TOP_BIN)
	$(TOP_BIN) +verilator+quiet +test=$(TEST) +seed=$(or $(SEED),1) $(ARGS)
