rtl/esn_pkg.sv
dv/tb/esn_write_sink_pkg.sv
rtl/esn_ram_1r1w.sv
rtl/esn_fifo.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_neuron_chk.sv
rtl/esn_membrane_writer.sv
rtl/esn_neuron.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
