# One clock at 533 MHz, times in ps
set clk_period 1876
create_clock -name clk -period $clk_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Every data port spends at most 30% of the cycle outside the block
#
# Below the tops rst_ni comes from the reset synchronizer's last flop, so it is timed like any
# other data input and its recovery and removal checks hold at the block's flops.
set top_level [expr {$::env(DESIGN_NAME) in {esn_mem esn_sensor}}]
set untimed_inputs [expr {$top_level ? {clk_i rst_ni} : {clk_i}}]
set data_inputs [delete_from_list [all_inputs] [get_ports $untimed_inputs]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min 20 $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min 0 [all_outputs]

# A top's reset port drives only the two flops of u_sync_reset, whose release is asynchronous by
# design and absorbed by the second flop, so the port is not timed (syn/timing.tcl checks this).
if {$top_level} {
  set_input_delay -clock clk -max 0 [get_ports rst_ni]
  set_input_delay -clock clk -min 0 [get_ports rst_ni]
  set_false_path -from [get_ports rst_ni]
}
