rtl/esn_pkg.sv
rtl/esn_fetch_pkg.sv
rtl/esn_ram_1p.sv
rtl/esn_ram_1r1w.sv
rtl/esn_fifo.sv
rtl/esn_fifo_ram.sv
rtl/esn_widx_decoder.sv
rtl/esn_gap_decoder.sv
rtl/esn_wbuf.sv
rtl/esn_fetch_pair.sv
rtl/esn_fetch_walker.sv
rtl/esn_fetch_header.sv
rtl/esn_fetch_dispatch.sv
rtl/esn_fetch.sv
rtl/esn_launch.sv
rtl/esn_im2col.sv
rtl/esn_mask_filter.sv
rtl/esn_psum_bank.sv
rtl/esn_accum_issue.sv
rtl/esn_accum_lanes.sv
rtl/esn_accum.sv
rtl/esn_spu.sv
rtl/esn_wfetch.sv
rtl/checkers/esn_ram_1r1w_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_wbuf_chk.sv
rtl/checkers/esn_fetch_chk.sv
rtl/checkers/esn_gap_decoder_chk.sv
rtl/checkers/esn_mask_filter_chk.sv
rtl/checkers/esn_mask_order_chk.sv
rtl/checkers/esn_accum_chk.sv
rtl/checkers/esn_launch_chk.sv
rtl/checkers/esn_spu_chk.sv
rtl/checkers/esn_fifo_chk.sv
rtl/checkers/esn_bind.sv
