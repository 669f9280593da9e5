# ============================================================================
# fl_reseq.mk : layout settings of the resequencer
# ============================================================================

# The register files of the window slots, slot maps and flow state have
# their pins on M4 at one edge, as in fl_mem, and get the same wider halo at
# that edge. The core grows to keep the cell area outside the halos.
export MACRO_PLACE_HALO = 4 2
export CORE_UTILIZATION = 40
