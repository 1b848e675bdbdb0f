[tasks]
item
handshake
order_first
order_second
progress
progress_cover
cover

[options]
item: mode prove
item: depth 1
handshake: mode prove
handshake: depth 1
order_first: mode prove
order_first: depth 1
order_second: mode prove
order_second: depth 1
progress: mode prove
progress: depth 1
progress_cover: mode cover
progress_cover: depth 10
cover: mode cover
cover: depth 12
timeout 600

[engines]
smtbmc bitwuzla

[script]
item: read_slang --top esn_launch_formal -G CheckItem=1 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
handshake: read_slang --top esn_launch_formal -G CheckItem=0 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
order_first: read_slang --top esn_launch_formal -G CheckItem=0 -G CheckOrder=1 -G OrderPair=0 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
order_second: read_slang --top esn_launch_formal -G CheckItem=0 -G CheckOrder=1 -G OrderPair=1 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
progress: read_slang --top esn_launch_formal -G Streams=3 -G CheckItem=0 -G CheckProgress=1 esn_pkg.sv esn_launch.sv esn_launch_formal.sv
progress_cover: read_slang --top esn_launch_formal -G Streams=3 -G CheckItem=0 -G CheckProgress=1 -D ESN_COVER esn_pkg.sv esn_launch.sv esn_launch_formal.sv
cover: read_slang --top esn_launch_formal -G CheckItem=1 -D ESN_COVER esn_pkg.sv esn_launch.sv esn_launch_formal.sv
prep -top esn_launch_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_launch.sv
esn_launch_formal.sv
