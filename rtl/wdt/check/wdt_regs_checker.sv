// wdt_regs_checker: the register domain. The clk trip copy has a cause and
// takes it from the snapshot, events leave only while the crossing is idle,
// the bad-key flag and the lock are sticky, a locked configuration holds,
// and COUNT_HI is the high byte of the snapshot COUNT_LO was read from.
// The first edge of each clock, which may come before reset reaches the
// flops, is never checked.
module wdt_regs_checker
  import reg_port_pkg::*;
  import wdt_pkg::*;
(
    input logic                           clk,
    input logic                           rst,
    input logic                           cross_rst,
    input logic        [WdtAddrWidth-1:0] addr,
    input logic                           read,
    input logic                           write,
    input logic        [RegDataWidth-1:0] wdata,
    input wdt_config_t                    config_q,
    input logic                           lock_q,
    input logic                           trip_q,
    input logic        [  CauseWidth-1:0] cause_q,
    input logic        [RegDataWidth-1:0] count_hi_q,
    input logic                           armed_q,
    input logic                           bad_key_q,
    input logic                           snapshot_tripped,
    input logic        [  CauseWidth-1:0] snapshot_cause,
    input logic        [RegDataWidth-1:0] snapshot_count_hi,
    input logic                           event_valid,
    input wdt_event_t                     event_word,
    input logic                           event_busy
);

  // The first edge of a clock may come before reset has reached the flops.
  bit started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_clk_trip_has_cause :
  assert property (@(posedge clk) disable iff (rst || !started) trip_q == (cause_q != '0))
  else $error("wdt_regs: clk trip flag and cause disagree");

  a_clk_cause_from_snapshot :
  assert property (@(posedge clk) disable iff (rst || cross_rst || !started) $rose(
      trip_q
  ) |-> $past(
      snapshot_tripped
  ) && (cause_q == $past(
      snapshot_cause
  )))
  else $error("wdt_regs: clk cause is not the snapshot's");

  a_clk_trip_held :
  assert property (@(posedge clk) disable iff (rst || !started) $past(
      trip_q
  ) |-> trip_q && $stable(
      cause_q
  ))
  else $error("wdt_regs: clk trip or cause changed before reset");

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
      bad_key_q
  ) |-> bad_key_q)
  else $error("wdt_regs: bad-key flag cleared without a reset");

  a_lock_sticky :
  assert property (@(posedge clk) disable iff (rst || !started) $past(lock_q) |-> lock_q)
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

endmodule
