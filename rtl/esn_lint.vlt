`verilator_config
// esn_pkg holds limits that not every build uses
lint_off -rule UNUSEDPARAM -file "*/esn_pkg.sv"
