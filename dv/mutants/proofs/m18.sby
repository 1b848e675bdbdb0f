# Miter of esn_accum_lanes against its m18 copy from one common state, proved by 1-induction on
# the invariant stated in m18_miter.sv. The bank is replaced in both copies by m18_psum_bank.sv.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --libmap m18.map --top m18_config esn_pkg.sv m18_miter.sv
prep -top m18_miter

[file m18.map]
library gold gold/esn_accum_lanes.sv;
library gate gate/esn_accum_lanes.sv;
library stub m18_psum_bank.sv;

[files]
# One package serves both copies, because slang takes a single definition of it. The table never
# mutates esn_pkg.sv.
esn_pkg.sv {gold}/rtl/esn_pkg.sv
gold/esn_accum_lanes.sv {gold}/rtl/esn_accum_lanes.sv
gate/esn_accum_lanes.sv {gate}/rtl/esn_accum_lanes.sv
m18_miter.sv {proofs}/m18_miter.sv
m18_psum_bank.sv {proofs}/m18_psum_bank.sv
