# Dentex-PP timing constraints at 320 MHz

current_design $::env(DESIGN_NAME)

set clk_name core_clock
set clk_period 3125
set io_max [expr {$clk_period * 0.3}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Constrain every port with separate maximum and minimum delays
set_input_delay -max $io_max -clock $clk_name [all_inputs -no_clocks]
set_input_delay -min $io_min -clock $clk_name [all_inputs -no_clocks]
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# The reset is asserted asynchronously and released through a synchronizer,
# so no path from the reset port is timed as data
set_false_path -from [get_ports rst_ni]
