# Elaboration check of the whole design as synthesis reads it (no checkers):
# fails on an undriven or multiply driven net, a combinational loop or a latch.
yosys -import
foreach banks {2 16} {
  design -reset
  read_slang --top overseer_seq_top -f rtl/overseer_seq.f -GRAM_BANKS=$banks
  hierarchy -check -top overseer_seq_top
  yosys proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none t:\$mem t:\$mem_v2
  puts "elab: RAM_BANKS=$banks clean"
}
