# ============================================================================
# tools.mk : synthesis lint of the shipped builds
# ============================================================================

GATESYN   ?= gatesyn
ELAB_DIR  := $(BUILD)/elab
ELAB_OPTS := --rules chip --no-latches

# Refuses latches, combinational loops, undriven and multiply driven nets.
# A missing top module is refused too, so the check cannot pass unread.
.PHONY: elab
elab:
	@mkdir -p $(ELAB_DIR)
	$(GATESYN) lint --top $(TOP) $(ELAB_OPTS) -f $(FULL_LIST) > $(ELAB_DIR)/$(TOP).log 2>&1 \
	    || { cat $(ELAB_DIR)/$(TOP).log; exit 1; }
	@grep -v '^Note' $(ELAB_DIR)/$(TOP).log || true
	$(GATESYN) lint --top $(TOP) $(ELAB_OPTS) -f $(REDUCED_LIST) > $(ELAB_DIR)/$(TOP)_reduced.log 2>&1 \
	    || { cat $(ELAB_DIR)/$(TOP)_reduced.log; exit 1; }
	@grep -v '^Note' $(ELAB_DIR)/$(TOP)_reduced.log || true

include tools/formal_sim.mk
