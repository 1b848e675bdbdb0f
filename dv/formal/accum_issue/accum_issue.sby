[tasks]
columns
cover

[options]
columns: mode prove
columns: depth 2
cover: mode cover
cover: depth 16
timeout 600

[engines]
smtbmc bitwuzla

[script]
columns: read_slang --top esn_accum_issue_formal esn_pkg.sv esn_accum_issue.sv esn_accum_issue_formal.sv
cover: read_slang --top esn_accum_issue_formal -D ESN_COVER esn_pkg.sv esn_accum_issue.sv esn_accum_issue_formal.sv
prep -top esn_accum_issue_formal

[files]
../../../rtl/esn_pkg.sv
../../../rtl/esn_accum_issue.sv
esn_accum_issue_formal.sv
