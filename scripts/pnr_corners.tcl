# Worst setup and hold slack per corner, and routed signal nets, of the finished layout:
# written to the flow's reports as 6_corners.rpt for scripts/pnr_report.py (make pnr-report).
# A block's config.mk may add three sections: OVERSEER_COPIES names instances whose cells are
# counted (the lockstep pair's two copies), OVERSEER_PASSTHROUGH names groups of
# "name {from ports} {to ports}" whose worst port-to-port delay is written per corner, and
# OVERSEER_REGPORT names the block's side of the register port, whose read budgets are
# written per corner (below).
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

# The register port's same-clock read takes one period in all (companion blocks' chapter,
# "Register port", "Protocol"). OVERSEER_REGPORT is "master {outputs} {inputs}" (the bridge:
# addr, wdata and strobes out, rdata in) or "slave {inputs} {outputs}" (a target: addr and
# read in, rdata out). Written per corner: the budget each side's constraints give it, taken
# from its timing paths at the ideal clock edges (the clock tree's insertion delay and the
# flops' setup time are the block's own use of its budget, checked by its setup slack):
#   out     master: from the launching edge to the required time at an output;
#   in      master: from an rdata input's arrival (its input delay) to the capturing edge;
#   through slave: from an input's arrival to the required time at rdata.
# Each is the largest over the paths' endpoints. The capturing edge is the required time plus
# the check's margin (setup time or output delay) less the capturing clock's network delay;
# the read launches one period earlier, at the edge that starts the strobe clock.
proc widest_budget { kind scene from to } {
  set ends [find_timing_paths -scenes $scene -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -from $from -to $to]
  set widest {}
  foreach end $ends {
    set points [get_property $end points]
    set start_arrival [get_property [lindex $points 0] arrival]
    set required [expr { [get_property [lindex $points end] arrival] \
      + [get_property $end slack] }]
    set period [get_property [get_property $end endpoint_clock] period]
    set capture [expr { $required + [sta::time_sta_ui [$end margin]] \
      - [sta::time_sta_ui [$end target_clk_delay]] }]
    switch -- $kind {
      out { set budget [expr { $required - ($capture - $period) }] }
      in { set budget [expr { $capture - $start_arrival }] }
      through { set budget [expr { $required - $start_arrival }] }
    }
    if { $widest eq {} || $budget > [lindex $widest 0] } {
      set widest [list $budget $period [get_full_name [get_property $end startpoint]] \
        [get_full_name [get_property $end endpoint]]]
    }
  }
  return $widest
}
proc mark_budget { report kind scene widest } {
  # No path: no line, which the report reads as a missing section.
  if { $widest eq {} } {
    return
  }
  lassign $widest budget period start end
  mark $report [format "regport %s %s budget %.3f period %.3f fraction %.4f from %s to %s" \
    $kind $scene $budget $period [expr { $budget / $period }] $start $end]
}
if { [info exists ::env(OVERSEER_REGPORT)] } {
  if { [llength $::env(OVERSEER_REGPORT)] != 3 } {
    error "OVERSEER_REGPORT: not \"master|slave {ports} {ports}\": $::env(OVERSEER_REGPORT)"
  }
  lassign $::env(OVERSEER_REGPORT) side first second
  # A pattern that names no port would leave -from or -to empty, that is unrestricted.
  foreach pattern [concat $first $second] {
    if { [llength [get_ports -quiet $pattern]] == 0 } {
      error "OVERSEER_REGPORT: no port matches $pattern"
    }
  }
  foreach scene [sta::scenes] {
    switch -- $side {
      master {
        mark_budget $report out $scene [widest_budget out $scene [all_registers -clock_pins] \
          [get_ports $first]]
        mark_budget $report in $scene [widest_budget in $scene [get_ports $second] \
          [all_registers -data_pins]]
      }
      slave {
        mark_budget $report through $scene [widest_budget through $scene [get_ports $first] \
          [get_ports $second]]
      }
      default {
        error "OVERSEER_REGPORT: side $side is neither master nor slave"
      }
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
