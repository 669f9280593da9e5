# ============================================================================
# fl_spray.mk : layout settings of the fabric transmit
# ============================================================================

# The queue of taken-back cells maps to 64x64 register files with their pins
# on M4 at one edge, so the block takes the wider halo and lower utilization
# of the other units that hold them.
export MACRO_PLACE_HALO = 4 2
export CORE_UTILIZATION = 40
