`verilator_config
// Only the RTL units are measured
coverage_off -file "*dv/tb/*"
coverage_off -file "*dv/unit/*"
coverage_off -file "*rtl/checkers/*"
