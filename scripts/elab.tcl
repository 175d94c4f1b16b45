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
  lockstep_cmp rtl/lockstep/lockstep.f {}
  lockstep_cmp rtl/lockstep/lockstep.f {-GGROUPS=1 -GDELAY=1 -GGROUP_WIDTHS=1}
  overseer_seq_lockstep rtl/lockstep/seq_lockstep.f {}
  overseer_rom_scrub rtl/rom_scrub/rom_scrub.f {}
  overseer_safe_out rtl/safe_out/safe_out.f {-GOUTPUTS=1 -GSAFE_VALUE=1'b1 -GFAULT_INPUTS=1}
  overseer_safe_out rtl/safe_out/safe_out.f {-GOUTPUTS=3 -GSAFE_VALUE=3'b101 -GFAULT_INPUTS=8}
  overseer_icap rtl/icap/icap.f {-GEVENT_DEPTH=2 -GCHANNELS=8}
  overseer_icap rtl/icap/icap.f {-GCHANNELS=8 -GEVENT_DEPTH=64}
  overseer_dualch rtl/dualch/dualch.f {}
  overseer_dualch rtl/dualch/dualch.f {-GPAIRS=4}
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
# The lockstep pair synthesized with the hierarchy kept, as the layout flow
# reads it: each copy must stay a separate instance of its own module, with
# cell counts within 1% of each other (synthesis may differ by a few cells).
design -reset
read_slang --keep-hierarchy --top overseer_seq_lockstep -f rtl/lockstep/seq_lockstep.f
hierarchy -check -top overseer_seq_lockstep
synth -top overseer_seq_lockstep -flatten -noabc
set copy_cells {}
foreach inst {u_master u_shadow} {
  select -assert-count 1 overseer_seq_lockstep/$inst
  set cells [tee -q -s result.string select -list overseer_seq_top*.$inst/c:*]
  set count [llength [split [string trim $cells] "\n"]]
  puts "elab: overseer_seq_lockstep $inst $count cells"
  lappend copy_cells $count
}
lassign $copy_cells master_cells shadow_cells
if {$master_cells < 1000 || $shadow_cells < 1000 ||
    abs($master_cells - $shadow_cells) * 100 > $master_cells} {
  error "elab: overseer_seq_lockstep copies merged or unequal: $master_cells and $shadow_cells cells"
}
