[tasks]
bundles
cover

[options]
bundles: mode prove
bundles: depth 2
cover: mode cover
cover: depth 8
timeout 600

[engines]
smtbmc bitwuzla

[script]
bundles: read_slang --top esn_spu_skid_formal --blackboxed-module esn_fetch --blackboxed-module esn_launch --blackboxed-module esn_mask_filter --blackboxed-module esn_accum esn_pkg.sv esn_ram_1p.sv esn_ram_1r1w.sv esn_fifo.sv esn_fifo_ram.sv esn_fetch_pkg.sv esn_widx_decoder.sv esn_gap_decoder.sv esn_wbuf.sv esn_fetch_pair.sv esn_fetch_walker.sv esn_fetch_header.sv esn_fetch_dispatch.sv esn_fetch.sv esn_launch.sv esn_im2col.sv esn_mask_filter.sv esn_psum_bank.sv esn_accum_issue.sv esn_accum_lanes.sv esn_accum.sv esn_spu.sv esn_spu_skid_formal.sv
cover: read_slang --top esn_spu_skid_formal -D ESN_COVER --blackboxed-module esn_fetch --blackboxed-module esn_launch --blackboxed-module esn_mask_filter --blackboxed-module esn_accum esn_pkg.sv esn_ram_1p.sv esn_ram_1r1w.sv esn_fifo.sv esn_fifo_ram.sv esn_fetch_pkg.sv esn_widx_decoder.sv esn_gap_decoder.sv esn_wbuf.sv esn_fetch_pair.sv esn_fetch_walker.sv esn_fetch_header.sv esn_fetch_dispatch.sv esn_fetch.sv esn_launch.sv esn_im2col.sv esn_mask_filter.sv esn_psum_bank.sv esn_accum_issue.sv esn_accum_lanes.sv esn_accum.sv esn_spu.sv esn_spu_skid_formal.sv
cutpoint -blackbox
prep -top esn_spu_skid_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_ram_1p.sv
../../../rtl/esn_ram_1r1w.sv
../../../rtl/esn_fifo.sv
../../../rtl/esn_fifo_ram.sv
../../../rtl/esn_fetch_pkg.sv
../../../rtl/esn_widx_decoder.sv
../../../rtl/esn_gap_decoder.sv
../../../rtl/esn_wbuf.sv
../../../rtl/esn_fetch_pair.sv
../../../rtl/esn_fetch_walker.sv
../../../rtl/esn_fetch_header.sv
../../../rtl/esn_fetch_dispatch.sv
../../../rtl/esn_fetch.sv
../../../rtl/esn_launch.sv
../../../rtl/esn_im2col.sv
../../../rtl/esn_mask_filter.sv
../../../rtl/esn_psum_bank.sv
../../../rtl/esn_accum_issue.sv
../../../rtl/esn_accum_lanes.sv
../../../rtl/esn_accum.sv
../../../rtl/esn_spu.sv
esn_spu_skid_formal.sv
