[options]
mode prove
timeout 900

[engines]
abc pdr

[script]
read_slang --top esn_accum_lanes_formal -G CheckLaneGating=1 -D ESN_RAM_TRACK=esn_accum_lanes_formal.tracked_row esn_pkg.sv esn_ram_1r1w.sv esn_psum_bank.sv esn_accum_lanes.sv esn_accum_lanes_formal.sv
prep -top esn_accum_lanes_formal

[files]
../../../rtl/esn_pkg.sv
../common/esn_ram_1r1w.sv
../../../rtl/esn_psum_bank.sv
../../../rtl/esn_accum_lanes.sv
esn_accum_lanes_formal.sv
