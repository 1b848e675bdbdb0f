[tasks]
order
cover

[options]
order: mode prove
order: depth 6
cover: mode cover
cover: depth 24
timeout 600

[engines]
smtbmc bitwuzla

[script]
order: read_slang --top esn_commit_order_formal esn_pkg.sv esn_fifo.sv esn_ram_1r1w.sv esn_sched.sv esn_commit.sv esn_commit_order_formal.sv
cover: read_slang --top esn_commit_order_formal -D ESN_COVER esn_pkg.sv esn_fifo.sv esn_ram_1r1w.sv esn_sched.sv esn_commit.sv esn_commit_order_formal.sv
prep -top esn_commit_order_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_fifo.sv
../common/esn_ram_1r1w.sv
../../../rtl/esn_sched.sv
../../../rtl/esn_commit.sv
esn_commit_order_formal.sv
