# =============================================================================
# top.sdc : constraints of wv_venc_top
# =============================================================================

# The layout flow reads a copy of this file from its results, where the
# shared budgets are not beside it, so they are then taken from the design
# folder of the flow
set sdc_dir [file dirname [info script]]
if {![file exists [file join $sdc_dir budgets.sdc]]} {
  set sdc_dir $::env(DESIGN_DIR)
}
source [file join $sdc_dir budgets.sdc]

set_input_delay -max $input_delay_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_delay_min -clock clk [get_ports rst_ni]

# At the top rst_ni reaches only the two flops of the synchronizer, whose
# asynchronous clear takes the assertion and whose two stages absorb the
# release, so the port is a false path. Every flop behind the synchronizer is
# timed from its output.
set_false_path -from [get_ports rst_ni]
