`verilator_config
// esn_pkg holds limits that not every build uses
lint_off -rule UNUSEDPARAM -file "*/esn_pkg.sv"
// AXI IDs are always 0 and read data return in order, so RID and BID carry nothing
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_rid_i*"
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_bid_i*"
// The DMA counts the beats of each burst itself, and the bound checker compares RLAST with that count
lint_off -rule UNUSEDSIGNAL -file "*/esn_dma.sv" -match "*m_axi_rlast_i*"
// The checker samples the reset level on the clock to check the AXI outputs during reset
lint_off -rule SYNCASYNCNET -file "*/checkers/esn_dma_chk.sv"
