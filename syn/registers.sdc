# =============================================================================
# registers.sdc : clock alone, for register paths of a unit
# =============================================================================
# Times in picoseconds. Ports are false paths, so that a budget at a port of
# a unit can not relax the build of its register paths.

set clock_period 1667

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_full_name $port] ne "rst_ni"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max 0 -clock clk $data_inputs
set_output_delay -max 0 -clock clk [all_outputs]
set_false_path -from $data_inputs
set_false_path -to [all_outputs]
set_false_path -from [get_ports rst_ni]
