rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_tiler.sv
rtl/esn_tile_issuer.sv
rtl/esn_seq.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_seq_chk.sv
rtl/checkers/esn_bind.sv
