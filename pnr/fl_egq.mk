# ============================================================================
# fl_egq.mk : layout settings of the egress queue
# ============================================================================

# The 64x64 register files have their pins on M4 at one edge and get the
# wider halo and lower utilization of fl_mem and fl_reseq.
export MACRO_PLACE_HALO = 4 2
export CORE_UTILIZATION = 40
