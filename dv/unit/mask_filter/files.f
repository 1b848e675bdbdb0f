rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_mask_filter.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_accum_chk.sv
rtl/checkers/esn_mask_filter_chk.sv
rtl/checkers/esn_mask_order_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
