[tasks]
hits

[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang --top esn_mask_filter_formal -D ESN_RAM_TRACK=esn_mask_filter_formal.tracked_addr esn_pkg.sv esn_ram_1r1w.sv esn_mask_filter.sv esn_mask_filter_formal.sv
prep -top esn_mask_filter_formal

[files]
../../../rtl/esn_pkg.sv
../common/esn_ram_1r1w.sv
../../../rtl/esn_mask_filter.sv
esn_mask_filter_formal.sv
