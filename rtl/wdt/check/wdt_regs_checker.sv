// wdt_regs_checker: the register domain. The clk trip copy has a cause,
// takes the watchdog's from the snapshot and CLOCK from the monitor, events
// leave only while the crossing is idle, the bad-key flag, the lock and the
// monitor's switch are sticky, a locked configuration holds, and COUNT_HI and
// MON_CNT_HI are the high bytes of the values their low bytes were read from.
// Nothing is checked before the first edge in reset.
module wdt_regs_checker
  import reg_port_pkg::*;
  import wdt_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic                                cross_rst,
    input logic            [ WdtAddrWidth-1:0] addr,
    input logic                                read,
    input logic                                write,
    input logic            [ RegDataWidth-1:0] wdata,
    input wdt_config_t                         config_q,
    input logic                                lock_q,
    input logic                                trip_q,
    input logic            [ClkCauseWidth-1:0] cause_q,
    input logic            [ RegDataWidth-1:0] count_hi_q,
    input logic                                armed_q,
    input logic                                bad_key_q,
    input logic                                snapshot_tripped,
    input logic            [   CauseWidth-1:0] snapshot_cause,
    input logic            [ RegDataWidth-1:0] snapshot_count_hi,
    input logic                                event_valid,
    input wdt_event_t                          event_word,
    input logic                                event_busy,
    input logic                                clock_fault,
    input logic                                mon_on_q,
    input wdt_mon_config_t                     mon_config_q,
    input logic            [ RegDataWidth-1:0] mon_count_hi_q,
    input logic            [ RegDataWidth-1:0] last_count_hi
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  a_clk_trip_has_cause :
  assert property (@(posedge clk) disable iff (rst || !started) trip_q == (cause_q != '0))
  else $error("wdt_regs: clk trip flag and cause disagree");

  a_clk_cause_from_snapshot :
  assert property (@(posedge clk) disable iff (rst || cross_rst || !started) ($past(
      cause_q[CauseWidth-1:0]
  ) == '0) && (cause_q[CauseWidth-1:0] != '0) |-> $past(
      snapshot_tripped
  ) && (cause_q[CauseWidth-1:0] == $past(
      snapshot_cause
  )))
  else $error("wdt_regs: clk cause is not the snapshot's");

  // A reset is taken at one edge at least (Reset conditioning): the properties over
  // two edges below hold from every edge out of reset to the next, !$past(rst).
  a_clk_trip_held :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      trip_q && !rst
  ) |-> trip_q && ((cause_q & $past(
      cause_q
  )) == $past(
      cause_q
  )))
  else $error("wdt_regs: clk trip or a cause bit fell before reset");

  a_clk_watchdog_cause_once :
  assert property (@(posedge clk) disable iff (rst || !started) ($past(
      cause_q[CauseWidth-1:0]
  ) != '0) && !$past(
      rst
  ) |-> $stable(
      cause_q[CauseWidth-1:0]
  ))
  else $error("wdt_regs: the copied watchdog cause changed");

  a_clock_cause :
  assert property (@(posedge clk) disable iff (rst || !started)
    !cause_q[CauseClockBit] |=> cause_q[CauseClockBit] == $past(
      clock_fault
  ))
  else $error("wdt_regs: CAUSE.CLOCK not set by exactly a window outside the band");

  a_mon_on_sticky :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      mon_on_q && !rst
  ) |-> mon_on_q)
  else $error("wdt_regs: clock monitor switched off before reset");

  a_locked_mon_config_holds :
  assert property (@(posedge clk) disable iff (rst || !started) lock_q |=> $stable(mon_config_q))
  else $error("wdt_regs: clock monitor settings changed while locked");

  a_mon_count_atomic :
  assert property (@(posedge clk) disable iff (rst || !started)
    read && (addr == RegMonCntLo) |=> mon_count_hi_q == $past(
      last_count_hi
  ))
  else $error("wdt_regs: MON_CNT_HI not from the count of the MON_CNT_LO read");

  a_event_only_when_idle :
  assert property (@(posedge clk) disable iff (cross_rst || !started) event_valid |-> !event_busy)
  else $error("wdt_regs: event sent while the crossing is busy");

  a_event_carries_config :
  assert property (@(posedge clk) disable iff (rst || cross_rst || !started)
    event_valid |-> event_word.settings == config_q)
  else $error("wdt_regs: event without the current configuration");

  a_service_after_keys :
  assert property (@(posedge clk) disable iff (rst || cross_rst || !started)
    event_valid && (event_word.kind == EventService) |->
      armed_q && write && (addr == RegKey) && (wdata == KeySecond))
  else $error("wdt_regs: service event without the second key");

  a_bad_key_sticky :
  assert property (@(posedge clk) disable iff (cross_rst || !started) $past(
      bad_key_q && !cross_rst
  ) |-> bad_key_q)
  else $error("wdt_regs: bad-key flag cleared without a reset");

  a_lock_sticky :
  assert property (@(posedge clk) disable iff (rst || !started) $past(lock_q && !rst) |-> lock_q)
  else $error("wdt_regs: lock cleared without a reset");

  a_locked_config_holds :
  assert property (@(posedge clk) disable iff (rst || !started) lock_q |=> $stable(config_q))
  else $error("wdt_regs: configuration changed while locked");

  a_count_atomic :
  assert property (@(posedge clk) disable iff (rst || !started)
    read && (addr == RegCountLo) |=> count_hi_q == $past(
      snapshot_count_hi
  ))
  else $error("wdt_regs: COUNT_HI not from the snapshot of the COUNT_LO read");

  c_service :
  cover property (@(posedge clk) disable iff (rst) event_valid && event_word.kind);
  c_bad_key :
  cover property (@(posedge clk) disable iff (rst) $rose(bad_key_q));
  c_locked_write :
  cover property (@(posedge clk) disable iff (rst) lock_q && write);
  c_clk_trip :
  cover property (@(posedge clk) disable iff (rst) $rose(trip_q));
  c_clock_trip_after_watchdog :
  cover property (@(posedge clk) disable iff (rst) (cause_q[CauseWidth-1:0] != '0) && $rose(
      cause_q[CauseClockBit]
  ));
  c_locked_mon_write :
  cover property (@(posedge clk) disable iff (rst)
    lock_q && write && (addr >= RegMonWinLo) && (addr <= RegMonMaxHi));

endmodule
