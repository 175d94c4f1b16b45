// uart_rx_checker: output handshake of the receiver, exclusive line-error
// flags, beats only on a baud tick, start detection after reset and after a
// character, and the state invariants it relies on.
// A clock edge at time 0, before reset is applied, is never checked.
module uart_rx_checker
  import overseer_pkg::*;
(
    input logic       clk,
    input logic       rst,
    input logic       tick,
    input logic       line_sync,
    input logic       valid,
    input logic       ready,
    input logic [7:0] data,
    input logic       framing_error,
    input logic       line_break,
    input logic       overrun,
    input logic       line_active,
    input logic       overrun_pending,
    input logic       state_idle,
    input logic       state_rearm,
    input logic       state_stop,
    input logic       state_known,
    input logic       sample_parked,
    input logic [2:0] vote_count,
    input logic       start_restart,
    input logic [3:0] sample_idx,
    input logic       state_start,
    input logic       state_data,
    input logic       shift_msb
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  // A beat holds, data and flags unchanged, until it is taken.
  a_valid_holds :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && !ready |=> valid && $stable(
      data
  ) && $stable(
      framing_error
  ) && $stable(
      line_break
  ) && $stable(
      overrun
  ))
  else $error("rx beat changed or dropped before ready");

  a_valid_after_reset :
  assert property (@(posedge clk) disable iff (!reset_seen) rst |=> !valid)
  else $error("rx beat valid after reset");

  a_error_flags_exclusive :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !(framing_error && line_break))
  else $error("framing_error and line_break both set");

  a_break_has_no_data :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && line_break |-> data == 8'h00)
  else $error("break beat with non-zero data bits");

  // Characters complete only on a sampling tick.
  a_beat_on_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) valid && !$past(
      valid && !ready
  ) |-> $past(
      tick
  ))
  else $error("rx beat loaded without a baud tick");

  // A lost character is remembered only while a beat waits, and is carried
  // by the next beat loaded.
  a_overrun_cause :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $rose(
      overrun_pending
  ) |-> $past(
      valid && !ready && tick
  ))
  else $error("overrun flagged while the last beat was taken");

  a_overrun_carried :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $fell(
      overrun_pending
  ) && !$past(
      rst
  ) |-> valid && overrun)
  else $error("overrun lost before a beat carried it");

  // A beat is offered inside the stop bit (data) or while waiting to re-arm
  // (line error), so line_active is still high when it appears.
  a_beat_while_active :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $rose(valid) |-> line_active)
  else $error("rx beat offered after line_active fell");

  a_line_active_state :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    line_active == (!state_idle || !sample_parked))
  else $error("line_active disagrees with the receiver state");

  // A low sample while waiting to re-arm keeps the receiver waiting.
  a_rearm_needs_high :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    state_rearm && tick && !line_sync |=> state_rearm)
  else $error("receiver re-armed on a low line");

  // Out of reset a start needs a tick that has sampled the line high.
  logic seen_high_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      seen_high_q <= 1'b0;
    end else if (tick && line_sync) begin
      seen_high_q <= 1'b1;
    end
  end

  a_start_needs_high_after_reset :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) !seen_high_q |-> state_idle)
  else $error("receiver left idle before it sampled the line high");

  // A character whose stop bit was voted 1 hands over to hunting, and the
  // first hunting tick takes a low line as a start, whatever stop sample 11
  // read: a glitch there cannot hide a back-to-back start.
  logic first_hunt_tick_q;

  always_ff @(posedge clk) begin
    if (rst) begin
      first_hunt_tick_q <= 1'b0;
    end else if (state_stop && tick) begin
      first_hunt_tick_q <= 1'b1;
    end else if (tick) begin
      first_hunt_tick_q <= 1'b0;
    end
  end

  a_start_at_first_hunt_tick :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    first_hunt_tick_q && state_idle && tick && !line_sync |=> !state_idle)
  else $error("low line at the first tick after a stop bit not taken as a start");

  a_state_known :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) state_known)
  else $error("receiver state outside its encoding");

  a_vote_count_range :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 32'(vote_count) <= VoteWindow)
  else $error("vote counter out of range");

  // The vote: the seven samples of a window that are one level but for a
  // single run of up to three inverted samples decide that level (start: no
  // false start unless restarting; data: the shifted bit; stop: no framing
  // error).
  function automatic logic one_short_run(input logic [6:0] inverted);
    logic found;
    found = (inverted == '0);
    for (int run = 1; run <= 3; run++) begin
      for (int first = 0; first + run <= 7; first++) begin
        if (inverted == 7'(((1 << run) - 1) << first)) found = 1'b1;
      end
    end
    return found;
  endfunction

  logic       window_tick;
  logic       decide_tick;
  logic [6:0] window_samples;
  logic [5:0] earlier_samples;

  assign window_tick = tick && (state_start || state_data || state_stop) &&
      (32'(sample_idx) >= VoteFirstSample) && (32'(sample_idx) <= VoteLastSample);
  assign decide_tick = window_tick && (32'(sample_idx) == VoteLastSample);
  assign window_samples = {earlier_samples, line_sync};

  always_ff @(posedge clk) begin
    if (window_tick) earlier_samples <= {earlier_samples[4:0], line_sync};
  end

  a_vote_start_high :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_start && !start_restart && one_short_run(
      ~window_samples
  ) |=> state_idle)
  else $error("start bit high but for a short run not taken as a false start");

  a_vote_start_low :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_start && !start_restart && one_short_run(
      window_samples
  ) |=> state_start)
  else $error("start bit low but for a short run taken as a false start");

  a_vote_data_high :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_data && one_short_run(
      ~window_samples
  ) |=> shift_msb)
  else $error("data bit high but for a short run decided low");

  a_vote_data_low :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_data && one_short_run(
      window_samples
  ) |=> !shift_msb)
  else $error("data bit low but for a short run decided high");

  a_vote_stop_high :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_stop && one_short_run(
      ~window_samples
  ) |=> state_idle)
  else $error("stop bit high but for a short run taken as a framing error");

  a_vote_stop_low :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    decide_tick && state_stop && one_short_run(
      window_samples
  ) |=> state_rearm)
  else $error("stop bit low but for a short run not taken as a line error");

  c_data_beat :
  cover property (@(posedge clk) disable iff (rst) valid && ready && !framing_error && !line_break);
  c_framing_error_beat :
  cover property (@(posedge clk) disable iff (rst) valid && ready && framing_error);
  c_line_break_beat :
  cover property (@(posedge clk) disable iff (rst) valid && ready && line_break);
  c_overrun_beat :
  cover property (@(posedge clk) disable iff (rst) valid && ready && overrun);
  c_start_restart :
  cover property (@(posedge clk) disable iff (rst) tick && start_restart);
  c_start_at_first_hunt_tick :
  cover property (@(posedge clk) disable iff (rst) first_hunt_tick_q && state_idle && tick && !line_sync);
  c_false_start :
  cover property (@(posedge clk) disable iff (rst) $fell(line_active) && !valid);

endmodule
