# ============================================================================
# fl_adm.mk : layout settings of the buffer manager
# ============================================================================

# The 64x64 register files have their pins on M4 at one edge. With the
# fewest macros an array they stood in long columns at the die edge, where
# global routing found more nets than tracks (the freed-page arrays), so they
# get the wider halo and lower utilization of fl_mem.
export MACRO_PLACE_HALO = 4 2
export CORE_UTILIZATION = 40
