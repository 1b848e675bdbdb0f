# m115: the pair sequencer queues a null job with all present bits set instead of none.
# The only reader of the job queue in esn_fetch is the row walker, so the miter takes each
# copy's pair sequencer and walker together, with every other input free and shared. Both
# modules have no parameters of their own and run on the esn_pkg values. The packages are
# global in SystemVerilog, so they are read once, from the original (m115 leaves them alone).
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang --libmap m115.map --top m115_config gold/esn_pkg.sv gold/esn_fetch_pkg.sv m115_ram.sv m115_miter.sv
prep -top m115_miter

[file m115.map]
library gold gold/esn_fifo.sv, gold/esn_wbuf.sv, gold/esn_widx_decoder.sv, gold/esn_fetch_pair.sv, gold/esn_fetch_walker.sv;
library gate gate/esn_fifo.sv, gate/esn_wbuf.sv, gate/esn_widx_decoder.sv, gate/esn_fetch_pair.sv, gate/esn_fetch_walker.sv;

[files]
gold {gold}/rtl
gate {gate}/rtl
{proofs}/m115_miter.sv
{proofs}/m115_ram.sv
