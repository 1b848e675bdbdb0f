# Sequential equivalence of m30 by k-induction, the bookkeeping invariant of m30_miter.sv
# proved along with it
[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
# One -v per file, because slang puts only the first file of a comma list into the library
read_slang --top m30_config {gold}/rtl/esn_pkg.sv {gold}/rtl/esn_fifo.sv {gold}/rtl/esn_wfetch.sv -v gate={gate}/rtl/esn_fifo.sv -v gate={gate}/rtl/esn_wfetch.sv {proofs}/m30_miter.sv
prep -top m30_miter
