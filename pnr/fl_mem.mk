# ============================================================================
# fl_mem.mk : layout settings of the memory ports
# ============================================================================

# The 120 register-file macros of the read buffers have all their pins on
# M4 at one edge. A wider halo at that edge leaves each pin wire room to
# step up to M5 beside the macro, and the core grows to keep the cell area
# outside the halos.
export MACRO_PLACE_HALO = 4 2
export CORE_UTILIZATION = 40
