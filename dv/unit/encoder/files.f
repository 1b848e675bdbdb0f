rtl/esn_pkg.sv
dv/tb/esn_write_sink_pkg.sv
rtl/esn_fifo.sv
rtl/checkers/esn_gap_encoder_chk.sv
rtl/esn_gap_spike_finder.sv
rtl/esn_gap_row_encoder.sv
rtl/esn_gap_writer.sv
rtl/esn_gap_encoder.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
