rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_fifo.sv
rtl/esn_dma_read.sv
rtl/esn_dma_write.sv
rtl/esn_dma.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_dma_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
