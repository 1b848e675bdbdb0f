[tasks]
sums
gating

[options]
mode prove
gating: depth 20
sums: depth 3
timeout 600

[engines]
smtbmc bitwuzla

[script]
sums: read_slang --top esn_accum_lanes_formal -G CheckLaneGating=0 -G Lanes=2 -G TrackedLane=1 -D ESN_RAM_TRACK=esn_accum_lanes_formal.tracked_row -D ESN_RAM_TRACK_SLICE=1 esn_pkg.sv esn_ram_1r1w.sv esn_psum_bank.sv esn_accum_lanes.sv esn_accum_lanes_formal.sv
gating: read_slang --top esn_accum_lanes_formal -G CheckLaneGating=1 -D ESN_RAM_TRACK=esn_accum_lanes_formal.tracked_row esn_pkg.sv esn_ram_1r1w.sv esn_psum_bank.sv esn_accum_lanes.sv esn_accum_lanes_formal.sv
prep -top esn_accum_lanes_formal

[files]
../../../rtl/esn_pkg.sv
../common/esn_ram_1r1w.sv
../../../rtl/esn_psum_bank.sv
../../../rtl/esn_accum_lanes.sv
esn_accum_lanes_formal.sv
