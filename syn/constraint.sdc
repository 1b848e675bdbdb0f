# One clock at 533 MHz, times in ps
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Every data port spends at most 30% of the cycle outside the block
set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# The reset port is asserted asynchronously and its release is synchronized to clk_i in esn_mem,
# so it is not timed as a data input.
set_input_delay -clock clk -max 0 [get_ports rst_ni]
set_input_delay -clock clk -min 0 [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
