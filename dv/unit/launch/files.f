rtl/esn_pkg.sv
rtl/esn_launch.sv
