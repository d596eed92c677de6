# Parser engine timing constraints

current_design dtx_parser

set clk_name core_clock
set clk_period 3125
set io_max [expr {$clk_period * 0.3}]
set io_min [expr {$clk_period * 0.05}]

create_clock -name $clk_name -period $clk_period [get_ports clk_i]

# Constrain data ports with separate maximum and minimum delays
set data_inputs [lsearch -inline -all -not -exact [all_inputs -no_clocks] [get_ports rst_ni]]
set_input_delay -max $io_max -clock $clk_name $data_inputs
set_input_delay -min $io_min -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name [all_outputs]
set_output_delay -min $io_min -clock $clk_name [all_outputs]

# Leave the reset out until placement, its tree is not buffered before then
set_false_path -from [get_ports rst_ni]
