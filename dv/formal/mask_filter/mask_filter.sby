[tasks]
hits
cover

[options]
hits: mode prove
hits: depth 4
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
hits: read_slang --top esn_mask_filter_formal -D ESN_RAM_TRACK=esn_mask_filter_formal.tracked_addr esn_pkg.sv esn_ram_1r1w.sv esn_mask_filter.sv esn_mask_filter_formal.sv
cover: read_slang --top esn_mask_filter_formal -D ESN_RAM_TRACK=esn_mask_filter_formal.tracked_addr -D ESN_COVER esn_pkg.sv esn_ram_1r1w.sv esn_mask_filter.sv esn_mask_filter_formal.sv
prep -top esn_mask_filter_formal

[files]
../../../rtl/esn_pkg.sv
../common/esn_ram_1r1w.sv
../../../rtl/esn_mask_filter.sv
esn_mask_filter_formal.sv
