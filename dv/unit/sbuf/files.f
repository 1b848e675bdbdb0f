rtl/esn_pkg.sv
rtl/esn_ram_1p.sv
rtl/esn_ram_1r1w.sv
rtl/esn_sbuf_check.sv
rtl/esn_sbuf_loader.sv
rtl/esn_sbuf_ring.sv
rtl/esn_sbuf.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_sbuf_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
