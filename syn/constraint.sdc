# One clock at 533 MHz (periods in ps); every port gets separate minimum and maximum delays
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# The reset is synchronized for deassertion inside the block, so its input path is not timed
set_false_path -from [get_ports rst_ni]
