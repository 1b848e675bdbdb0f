rtl/esn_pkg.sv
rtl/esn_sched.sv
rtl/checkers/esn_sched_chk.sv
rtl/checkers/esn_bind.sv
