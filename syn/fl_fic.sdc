# ============================================================================
# fl_fic.sdc : core clock and port budgets
# ============================================================================

# Times are in picoseconds, the unit of the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Core clock
# ----------------------------------------------------------------------------

set clock_period 1667
set clock_port   clk

create_clock -name core_clk -period $clock_period [get_ports $clock_port]

# Uncertainty. The clock source is given 30 ps of period jitter. Before the
# clock tree is built the skew between registers is not known, so synthesis
# adds an estimate of 50 ps to setup and 20 ps to hold. The layout's own
# constraints take the skew estimate out again once the tree is propagated.
set clock_jitter       30
set setup_skew_budget  50
set hold_skew_budget   20

set_clock_uncertainty -setup [expr {$clock_jitter + $setup_skew_budget}] [get_clocks core_clk]
set_clock_uncertainty -hold  $hold_skew_budget [get_clocks core_clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------

# Every neighbour of the block, and of each unit when a unit is built alone,
# launches from a register and captures into one. The outside logic and the
# top-level wire are given 30% of the period on either side (500 ps), which
# leaves 70% to the block. The minimum delays stand for the fastest clock to
# output of a neighbouring flop (input, 50 ps) and the hold time of a
# receiving flop (output, 20 ps, hence the negative value), so hold is
# checked at every port by the layout.
set input_delay_max   500
set input_delay_min    50
set output_delay_max  500
set output_delay_min  -20

set data_inputs [all_inputs -no_clocks]

set_input_delay  -clock core_clk -max $input_delay_max  $data_inputs
set_input_delay  -clock core_clk -min $input_delay_min  $data_inputs
set_output_delay -clock core_clk -max $output_delay_max [all_outputs]
set_output_delay -clock core_clk -min $output_delay_min [all_outputs]

# Every input is driven by a neighbour's register through a small buffer,
# so inputs see the slew of a two-fold buffer and not an ideal edge. Every
# output drives a few pins of the neighbour and the top-level wire to it,
# taken as 6 fF (about four 0.5 fF gate pins and 4 fF of wire).
set input_driver  BUFx2_ASAP7_75t_R
set output_load   6

set_driving_cell -lib_cell $input_driver -pin Y $data_inputs
set_load $output_load [all_outputs]

# ----------------------------------------------------------------------------
# Design rules
# ----------------------------------------------------------------------------

# The slew limit of the ASAP7 cells, set on the design so that the buffering
# of wide fan-outs in synthesis holds to it as the layout's repair does.
set max_transition 320

set_max_transition $max_transition [current_design]

# ----------------------------------------------------------------------------
# Reset
# ----------------------------------------------------------------------------

# Before placement the reset net reaches every register without a buffer, so
# recovery and removal at the asynchronous pins cannot be judged yet. The
# synthesis run sets FL_DATA_PINS_ONLY to time data pins alone; the layout
# leaves it unset and times the buffered reset tree in full.
if {[info exists ::env(FL_DATA_PINS_ONLY)] && $::env(FL_DATA_PINS_ONLY)} {
  set_false_path -to [all_registers -async_pins]
}
