# Worst setup and hold slack per corner, and routed signal nets, of the finished layout:
# written to the flow's reports as 6_corners.rpt for scripts/pnr_report.py (make pnr-report).
# A block's config.mk may add two sections: OVERSEER_COPIES names instances whose cells are
# counted (the lockstep pair's two copies), OVERSEER_PASSTHROUGH names groups of
# "name {from ports} {to ports}" whose worst port-to-port delay is written per corner.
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

# The delay of a combinational path from an input port to an output port: the arrival at
# its last point less the arrival (the input delay) at its first.
if { [info exists ::env(OVERSEER_PASSTHROUGH)] } {
  foreach { name from to } $::env(OVERSEER_PASSTHROUGH) {
    foreach scene [sta::scenes] {
      set ends [find_timing_paths -scenes $scene -path_delay max -group_path_count 1 \
        -from [get_ports $from] -to [get_ports $to]]
      if { [llength $ends] == 0 } {
        continue
      }
      # One path a path group: the group with the least slack.
      set end [lindex $ends 0]
      foreach other $ends {
        if { [get_property $other slack] < [get_property $end slack] } {
          set end $other
        }
      }
      set points [get_property $end points]
      set delay [expr { [get_property [lindex $points end] arrival] \
        - [get_property [lindex $points 0] arrival] }]
      mark $report [format "passthrough %s %s delay %.3f slack %.3f from %s to %s" $name \
        $scene $delay [get_property $end slack] [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
}

set block [ord::get_db_block]
if { [info exists ::env(OVERSEER_COPIES)] } {
  foreach copy $::env(OVERSEER_COPIES) {
    set cells 0
    foreach inst [$block getInsts] {
      if { [string first "$copy/" [$inst getName]] == 0 } {
        incr cells
      }
    }
    mark $report "copy $copy cells $cells"
  }
}

# A net with fewer than two pins needs no wire.
set signal_nets 0
set routed_nets 0
foreach net [$block getNets] {
  if { [$net isSpecial] || [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr signal_nets
  if { [$net getWire] ne "NULL" } {
    incr routed_nets
  }
}
mark $report "signal nets $signal_nets routed $routed_nets"
