rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_widx_decoder.sv
rtl/esn_wbuf.sv
rtl/esn_gap_decoder.sv
rtl/esn_fetch.sv
