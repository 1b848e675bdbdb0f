rtl/esn_pkg.sv
rtl/esn_ram_1p.sv
rtl/esn_ram_1r1w.sv
rtl/esn_sync_reset.sv
rtl/esn_fifo.sv
rtl/esn_fifo_ram.sv
rtl/esn_regs.sv
rtl/esn_dma_read.sv
rtl/esn_dma_write.sv
rtl/esn_dma.sv
rtl/esn_dir_prefetch.sv
rtl/esn_sbuf_check.sv
rtl/esn_sbuf_loader.sv
rtl/esn_sbuf_ring.sv
rtl/esn_sbuf.sv
rtl/esn_mbuf.sv
rtl/esn_wfetch.sv
rtl/esn_tiler.sv
rtl/esn_tile_issuer.sv
rtl/esn_seq.sv
rtl/esn_sched.sv
rtl/esn_fetch_pkg.sv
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
rtl/esn_commit.sv
rtl/esn_membrane_writer.sv
rtl/esn_neuron.sv
rtl/esn_gap_spike_finder.sv
rtl/esn_gap_row_encoder.sv
rtl/esn_gap_writer.sv
rtl/esn_gap_encoder.sv
rtl/esn_group.sv
rtl/esn_core.sv
