# Worst setup path of a synthesized netlist at the slow corner (no wires): sta syn/timing.tcl
set libs [regexp -all -inline {\S+} $::env(ESN_LIBS)]
foreach lib $libs { read_liberty $lib }
read_verilog $::env(ESN_NETLIST)
link_design $::env(ESN_TOP)
read_sdc $::env(ESN_SDC)
report_checks -path_delay max -group_path_count 1 -digits 0
report_worst_slack -max -digits 0
