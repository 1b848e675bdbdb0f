# The binner start request that esn_mem ties off, followed into esn_regs
#
# Every submodule of the core but esn_regs is read as a black box. The cut is sound because the
# row leaves their sources alone, and eqy pairs the black box instances by name and must prove
# their inputs equal, so a change that reaches one of them fails the proof. The changed input is
# left unmatched because it differs by design, and only what esn_regs makes of it is compared.

[gold]
read_slang --top esn_mem --blackboxed-module esn_seq --blackboxed-module esn_sched --blackboxed-module esn_dma --blackboxed-module esn_sbuf --blackboxed-module esn_dir_prefetch --blackboxed-module esn_mbuf --blackboxed-module esn_wfetch --blackboxed-module esn_group {gold}/rtl/*.sv
prep -flatten -top esn_mem
memory_map

[gate]
read_slang --top esn_mem --blackboxed-module esn_seq --blackboxed-module esn_sched --blackboxed-module esn_dma --blackboxed-module esn_sbuf --blackboxed-module esn_dir_prefetch --blackboxed-module esn_mbuf --blackboxed-module esn_wfetch --blackboxed-module esn_group {gate}/rtl/*.sv
prep -flatten -top esn_mem
memory_map

[match esn_mem]
gold-nomatch u_core.bin_regs_start_valid_i,u_core.u_regs.bin_regs_start_valid_i
gate-nomatch u_core.bin_regs_start_valid_i,u_core.u_regs.bin_regs_start_valid_i

# One partition per net, not per bit
[collect *]
join *

[strategy sat]
use sat
depth 5
