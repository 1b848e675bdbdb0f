rtl/esn_pkg.sv
rtl/esn_launch.sv
rtl/checkers/esn_launch_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
