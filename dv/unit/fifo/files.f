rtl/esn_fifo.sv
rtl/checkers/esn_fifo_chk.sv
