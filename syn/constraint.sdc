current_design $::env(DESIGN_NAME)

set clk_period 2600
set input_max [expr {$clk_period * 0.30}]
set input_min [expr {$clk_period * 0.05}]
set output_max [expr {$clk_period * 0.30}]
set output_min [expr {$clk_period * 0.05}]

create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# the reset is deasserted synchronously outside the block and fans out unbuffered before placement
set_input_delay -max $input_max -clock clk [get_ports rst_ni]
set_input_delay -min $input_min -clock clk [get_ports rst_ni]
