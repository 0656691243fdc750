# =============================================================================
# budgets.sdc : clock and port budgets of every top
# =============================================================================
# Times in picoseconds, as the ASAP7 libraries use them.

set clock_period      1667
set input_delay_max    500
set input_delay_min     50
set output_delay_max   500
set output_delay_min    50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Data inputs, all but the clock and the reset
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_delay_max  -clock clk $data_inputs
set_input_delay  -min $input_delay_min  -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
