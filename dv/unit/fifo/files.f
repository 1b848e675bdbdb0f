rtl/esn_fifo.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
