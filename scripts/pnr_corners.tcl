# Worst setup and hold slack per corner, and routed signal nets, of the finished layout:
# written to the flow's reports as 6_corners.rpt for scripts/pnr_report.py (make pnr-report).
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
# The extracted parasitics of the finish step; without them the slack would be an estimate.
read_spef $::env(RESULTS_DIR)/6_final.spef

set report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $report w]
close $channel
proc mark { report text } {
  set channel [open $report a]
  puts $channel $text
  close $channel
}
foreach scene [sta::scenes] {
  mark $report "corner $scene setup"
  report_checks -scenes $scene -path_delay max -format slack_only -digits 3 >> $report
  mark $report "corner $scene hold"
  report_checks -scenes $scene -path_delay min -format slack_only -digits 3 >> $report
}

# A net with fewer than two pins needs no wire.
set signal_nets 0
set routed_nets 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
mark $report "signal nets $signal_nets routed $routed_nets"
