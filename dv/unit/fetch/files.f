rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_widx_decoder.sv
rtl/esn_wbuf.sv
rtl/esn_gap_decoder.sv
rtl/esn_fetch.sv
rtl/checkers/esn_fetch_chk.sv
rtl/checkers/esn_gap_decoder_chk.sv
