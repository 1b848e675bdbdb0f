rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_dir_prefetch.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_dir_prefetch_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
