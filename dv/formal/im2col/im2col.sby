[options]
mode prove
depth 1
timeout 600

[engines]
smtbmc bitwuzla

[script]
read_slang --top esn_im2col_formal esn_pkg.sv esn_im2col.sv esn_im2col_formal.sv
prep -top esn_im2col_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_im2col.sv
esn_im2col_formal.sv
