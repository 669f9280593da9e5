# ============================================================================
# fl_fic_layout.sdc : port budgets timed from the clock tree
# ============================================================================

# The clock, budgets and design rules are those of synthesis.
source $::env(FL_BASE_SDC)

# ----------------------------------------------------------------------------
# Uncertainty
# ----------------------------------------------------------------------------

# Once the tree is built the layout times its real skew, so only the jitter
# of the clock source stays as setup uncertainty. Hold keeps 10 ps for the
# difference between the extracted and the silicon tree.
set_clock_uncertainty -setup $clock_jitter [get_clocks core_clk]
set_clock_uncertainty -hold  10 [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Port reference
# ----------------------------------------------------------------------------

# A unit's neighbours launch and capture at the end of clock trees about as
# deep as its own, not at the clock port. The port budgets are therefore
# counted from the clock's arrival at the clock pin of one flop of the unit
# (the first in netlist order), so in each corner they carry the insertion
# delay of the unit's own tree. Memory macros are passed over, because the
# tree may reach them far earlier than the flops. Before the tree is built
# the arrival is ideal and the budgets are those of synthesis.
set port_reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_property $pin instance] is_memory]} {
    set port_reference $pin
    break
  }
}
if {$port_reference eq ""} {
  error "no flop to time the ports from"
}

set_input_delay  -clock core_clk -reference_pin $port_reference -max $input_delay_max  $data_inputs
set_input_delay  -clock core_clk -reference_pin $port_reference -min $input_delay_min  $data_inputs
set_output_delay -clock core_clk -reference_pin $port_reference -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -reference_pin $port_reference -min $output_delay_min [all_outputs]
