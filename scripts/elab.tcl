# Elaboration check of the sequencer and of each companion block as synthesis
# reads them (no checkers): fails on an undriven or multiply driven net, a
# combinational loop, a latch or an inferred memory.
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
# Companion blocks: top, file list, parameter overrides.
foreach {top list params} {
  overseer_wdt rtl/wdt/wdt.f {}
  overseer_safe_out rtl/safe_out/safe_out.f {}
  overseer_safe_out rtl/safe_out/safe_out.f {-GOUTPUTS=3 -GSAFE_VALUE=3'b101}
  overseer_safe_out rtl/safe_out/safe_out.f {-GOUTPUTS=1 -GSAFE_VALUE=1'b1}
  mmio_bridge rtl/mmio_bridge/mmio_bridge.f {}
  mmio_bridge rtl/mmio_bridge/mmio_bridge.f {-GTARGETS=1 -GRETRY_LIMIT=0}
  overseer_icap rtl/icap/icap.f {}
  overseer_icap rtl/icap/icap.f {-GCHANNELS=1}
  overseer_icap rtl/icap/icap.f {-GCHANNELS=8}
} {
  design -reset
  read_slang --top $top -f $list {*}$params
  hierarchy -check -top $top
  yosys proc
  flatten
  opt_clean
  check -assert
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  select -assert-none t:\$mem t:\$mem_v2
  puts "elab: $top $params clean"
}
