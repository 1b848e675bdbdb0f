[tasks]
prove
order

[options]
prove: mode prove
prove: depth 3
order: mode prove
order: depth 3

[engines]
prove: abc pdr
order: abc pdr

[script]
prove: read_slang --unroll-limit 100000 --top esn_launch_formal -G FreeHeads=1 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
order: read_slang --unroll-limit 100000 --top esn_launch_formal -G FreeHeads=0 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
prep -top esn_launch_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_launch.sv
esn_launch_formal.sv
