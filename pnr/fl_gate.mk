# ============================================================================
# fl_gate.mk : layout settings of the reset and port gating block
# ============================================================================

# About sixty cells against some hundred pins, so the core is sized for the
# pin edge and not for the cells
export CORE_UTILIZATION = 5
