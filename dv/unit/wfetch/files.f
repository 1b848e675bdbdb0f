rtl/esn_pkg.sv
rtl/esn_fifo.sv
rtl/esn_wfetch.sv
