# Elaboration check: the whole shipped design must read, and have no latch, logic loop or bad driver
yosys -import

foreach top {esn_mem esn_sensor} {
  design -reset
  read_slang -f rtl/$top.f --top $top
  hierarchy -check -top $top
  yosys proc
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
  log "elab $top: clean"
}
