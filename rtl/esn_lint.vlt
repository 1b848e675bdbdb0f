`verilator_config
// esn_pkg holds limits that not every build uses
lint_off -rule UNUSEDPARAM -file "*/esn_pkg.sv"
// The accumulator needs only the tile slot, ordinal and lanes of a mask entry
lint_off -rule UNUSEDSIGNAL -file "*/esn_accum.sv" -match "*mbuf_accum_entry_i*"
// The tile slot is carried to the write stage for the bound checker only
lint_off -rule UNUSEDSIGNAL -file "*/esn_accum_lanes.sv" -match "*s4_bundle_q*"
// The mask filter port list carries the layer configuration for uniformity, the index needs none of it
lint_off -rule UNUSEDSIGNAL -file "*/esn_mask_filter.sv" -match "*seq_all_cfg_i*"
// The mask filter keeps no lane masks
lint_off -rule UNUSEDSIGNAL -file "*/esn_mask_filter.sv" -match "*mbuf_filter_entry_i*"
// AXI IDs are always 0 and read data return in order, so RID and BID carry nothing
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_rid_i*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_bid_i*"
// The DMA counts the beats of each burst itself, and the bound checker compares RLAST with that count
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_rlast_i*"
// APB address bits [1:0] are ignored by the register map
lint_off -rule UNUSEDSIGNAL -file "*/esn_regs.sv" -match "*'apb_paddr_i'*"
// Reserved descriptor bits and words 18 to 31 are read but ignored
lint_off -rule UNUSEDSIGNAL -file "*/esn_seq.sv" -match "*'word*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_seq.sv" -match "*'desc_q'*"
// The tiler and the issuer read only the layer fields that shape the work order
lint_off -rule UNUSEDSIGNAL -file "*/esn_tiler.sv" -match "*'cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_tile_issuer.sv" -match "*'cfg'*"
// The issuer keeps its own alternating tile slot instead of the one in the tile record
lint_off -rule UNUSEDSIGNAL -file "*/esn_tile_issuer.sv" -match "*'cur_tile_q'*"
// These checkers reset their shadow counters asynchronously and also sample the reset level in
// properties (disable iff, AXI levels during reset)
lint_off -rule SYNCASYNCNET -file "*/checkers/esn_dma_chk.sv"
lint_off -rule SYNCASYNCNET -file "*/checkers/esn_sbuf_chk.sv"
// The S-Buffer reads only the input shape fields of the layer configuration
lint_off -rule UNUSEDSIGNAL -file "*/esn_sbuf_check.sv" -match "*seq_all_cfg_i*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_sbuf_loader.sv" -match "*seq_all_cfg_i*"
// The neuron unit and the encoder read only a few fields of the layer and context structs
lint_off -rule UNUSEDSIGNAL -file "*/esn_neuron.sv" -match "*'seq_all_cfg_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_neuron.sv" -match "*'commit_neuron_ctx_i'*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_gap_encoder.sv" -match "*'seq_all_cfg_i'*"
// A row tag carries fields that earlier stages use, and the fire stage reads the rest
lint_off -rule UNUSEDSIGNAL -file "*/esn_neuron.sv" -match "*'fire_tag'*"
// The leak product drops its eight fraction bits
lint_off -rule UNUSEDSIGNAL -file "*/esn_neuron.sv" -match "*'product'*"
// Run ends are searched in every membrane FIFO entry, so the head's own flag is not read
lint_off -rule UNUSEDSIGNAL -file "*/esn_neuron.sv" -match "*'membrane_head'*"
// The accumulator and mask filter checkers disable their properties on the reset level
lint_off -rule SYNCASYNCNET -file "*/checkers/esn_accum_chk.sv"
lint_off -rule SYNCASYNCNET -file "*/checkers/esn_mask_filter_chk.sv"
// The front end reads only the input shape, kernel and code width fields of the layer configuration
lint_off -rule UNUSEDSIGNAL -file "*/esn_fetch_*.sv" -match "*'cfg'*"
// The dispatcher and the gap decoders each read only their own fields of a row record
lint_off -rule UNUSEDSIGNAL -file "*/esn_fetch*.sv" -match "*'record'*"
// The pair sequencer needs only the full flags of its queues
lint_off -rule PINCONNECTEMPTY -file "*/esn_fetch_pair.sv" -match "*count_o*"
// The mask loader reads only the mask addresses and C_out of the layer, and needs no row count
lint_off -rule UNUSEDSIGNAL -file "*/esn_mbuf.sv" -match "*seq_all_cfg_i*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_mbuf.sv" -match "*seq_mbuf_load_i*"
// The synchronizer's first flop is the data input of the second, both under the asynchronous reset
lint_off -rule SYNCASYNCNET -file "*/esn_sync_reset.sv"
// The context valid bits are part of the scheduler's table; the units read only the table
lint_off -rule UNUSEDSIGNAL -file "*/esn_core.sv" -match "*sched_all_ctx_valid*"
// The group index of the weight fetcher only names its DMA client
lint_off -rule UNUSEDPARAM -file "*/esn_wfetch.sv" -match "*GroupIndex*"
// The weight fetcher reads only the block geometry and the weight base of the layer
lint_off -rule UNUSEDSIGNAL -file "*/esn_wfetch.sv" -match "*seq_all_cfg_i*"
// esn_mem has no binner and leaves the core's binner outputs open
lint_off -rule PINCONNECTEMPTY -file "*/esn_mem.sv"
// A FIFO's flags and count are left open where its user does not need them
lint_off -rule PINCONNECTEMPTY -file "*/esn_*.sv" -match "*'valid_o'*"
lint_off -rule PINCONNECTEMPTY -file "*/esn_*.sv" -match "*'full_o'*"
lint_off -rule PINCONNECTEMPTY -file "*/esn_*.sv" -match "*'count_o'*"
// Reserved bits [62:51] of an address-event word are ignored
lint_off -rule UNUSEDSIGNAL -file "*/esn_binner_intake.sv" -match "*'s_axis_aer_tdata_i'*"
// The window compares use only the sign of each 32-bit difference
lint_off -rule UNUSEDSIGNAL -file "*/esn_binner_intake.sv" -match "*'from_*"
// Each binner unit reads only the settings it needs
lint_off -rule UNUSEDSIGNAL -file "*/esn_binner_*.sv" -match "*'regs_all_cfg_i'*"
// Only the macro build of the RAM wrapper reads its macro threshold
lint_off -rule UNUSEDPARAM -file "*/esn_ram_1r1w.sv" -match "*MacroBits*"
