rtl/esn_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_fifo.sv
rtl/esn_gap_row_encoder.sv
rtl/esn_gap_writer.sv
rtl/esn_binner_regs.sv
rtl/esn_binner_intake.sv
rtl/esn_binner_scan.sv
rtl/esn_binner_sets.sv
rtl/esn_binner_class.sv
rtl/esn_binner_results.sv
rtl/esn_binner.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_binner_chk.sv
rtl/checkers/esn_bind.sv
