# Elaboration check of one shipped top (ESN_TOP, the core's files and its own): it must read, and have no latch, logic loop or bad driver
yosys -import

set top $::env(ESN_TOP)
read_slang -f rtl/esn_core.f -f rtl/$top.f --top $top
hierarchy -check -top $top
yosys proc
opt_clean
select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
check -assert
log "elab $top: clean"
