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
