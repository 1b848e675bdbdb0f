# The write response ID of esn_sensor, followed through the core into the DMA's write side
#
# The binner, the RAM model of the write buffer and every submodule of the core but the DMA and
# its write side are read as black boxes. The cut is sound because the row leaves their sources
# alone, and eqy pairs the black box instances by name and must prove their inputs equal, so a
# change that reaches one of them fails the proof. The changed ID is left unmatched because it
# differs by design, and only what the DMA makes of it is compared.

[gold]
read_slang --top esn_sensor --blackboxed-module esn_binner --blackboxed-module esn_regs --blackboxed-module esn_seq --blackboxed-module esn_sched --blackboxed-module esn_sbuf --blackboxed-module esn_dir_prefetch --blackboxed-module esn_mbuf --blackboxed-module esn_wfetch --blackboxed-module esn_group --blackboxed-module esn_dma_read --blackboxed-module esn_ram_1r1w {gold}/rtl/*.sv
prep -flatten -top esn_sensor
memory_map

[gate]
read_slang --top esn_sensor --blackboxed-module esn_binner --blackboxed-module esn_regs --blackboxed-module esn_seq --blackboxed-module esn_sched --blackboxed-module esn_sbuf --blackboxed-module esn_dir_prefetch --blackboxed-module esn_mbuf --blackboxed-module esn_wfetch --blackboxed-module esn_group --blackboxed-module esn_dma_read --blackboxed-module esn_ram_1r1w {gate}/rtl/*.sv
prep -flatten -top esn_sensor
memory_map

[match esn_sensor]
gold-nomatch u_core.m_axi_bid_i,u_core.u_dma.m_axi_bid_i
gate-nomatch u_core.m_axi_bid_i,u_core.u_dma.m_axi_bid_i

# One partition per net, not per bit
[collect *]
join *

[strategy sat]
use sat
depth 5
