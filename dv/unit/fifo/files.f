rtl/esn_ram_1r1w.sv
rtl/esn_fifo.sv
rtl/esn_fifo_ram.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
