# =============================================================================
# unit.sdc : constraints of a unit top, reset timed to the clock
# =============================================================================

# The layout flow reads a copy of this file from its results, where the
# shared budgets are not beside it, so they are then taken from the design
# folder of the flow
set sdc_dir [file dirname [info script]]
if {![file exists [file join $sdc_dir budgets.sdc]]} {
  set sdc_dir $::env(DESIGN_DIR)
}
source [file join $sdc_dir budgets.sdc]

# -----------------------------------------------------------------------------
# Reset
# -----------------------------------------------------------------------------
# The rst_ni of a unit is the output of the synchronizer flop of the top
# (DFFASRHQNx1), released on the rising clock. Its delay is that flop's clock
# to QN in the RVT Liberty at a clock transition of 20 ps and a load of
# 2.88 fF: 109 ps at SS and 51 ps at FF. One file serves both corners, so the
# maximum takes the slow figure and the minimum the fast one.
set reset_delay_max   110
set reset_delay_min    50

set_input_delay -max $reset_delay_max -clock clk [get_ports rst_ni]
set_input_delay -min $reset_delay_min -clock clk [get_ports rst_ni]

# Before placement the reset net is one unbuffered wire to every flop it
# clears, so its delay means nothing. Synthesis, run with RESET_UNBUFFERED set,
# therefore takes the reset as a false path and times the data pins alone.
# Layout buffers the net after placement and times recovery and removal.
if {[info exists ::env(RESET_UNBUFFERED)]} {
  set_false_path -from [get_ports rst_ni]
}
