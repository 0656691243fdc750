# =============================================================================
# registers.sdc : clock alone, for register-to-register figures
# =============================================================================
# Times in picoseconds. Every port is a false path, so that a budget at a port
# of a unit can not relax the build of its register paths. A run under this
# file gives register-to-register figures only. It times no port and not the
# release of the reset, which the top and unit constraints do.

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
