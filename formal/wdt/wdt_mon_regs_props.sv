// wdt_mon_regs_props: the register domain's side of the clock monitor as
// immediate assertions for SymbiYosys, bound into wdt_regs: a flagged window
// sets CAUSE.CLOCK and the clk trip at the edge that ends it, CLOCK is set by
// nothing else, the trip has a cause, cause bits, the trip and the monitor's
// switch never fall before rst_n, and the monitor's settings hold while
// locked.
module wdt_mon_regs_props
  import wdt_pkg::*;
(
    input logic                                clk,
    input logic                                rst,
    input logic                                trip_q,
    input logic            [ClkCauseWidth-1:0] cause_q,
    input logic                                lock_q,
    input logic                                mon_on_q,
    input wdt_mon_config_t                     mon_config_q,
    input logic                                clock_fault
);

  logic                                past_valid = 1'b0;
  logic                                past_rst;
  logic                                past_trip;
  logic            [ClkCauseWidth-1:0] past_cause;
  logic                                past_lock;
  logic                                past_on;
  wdt_mon_config_t                     past_config;
  logic                                past_fault;

  always_ff @(posedge clk) begin
    past_valid  <= 1'b1;
    past_rst    <= rst;
    past_trip   <= trip_q;
    past_cause  <= cause_q;
    past_lock   <= lock_q;
    past_on     <= mon_on_q;
    past_config <= mon_config_q;
    past_fault  <= clock_fault;
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_clock_cause_set : assert (!past_fault || (cause_q[CauseClockBit] && trip_q));
      a_clock_cause_only :
      assert (past_cause[CauseClockBit] || !cause_q[CauseClockBit] || past_fault);
      a_trip_has_cause : assert (trip_q == (cause_q != '0));
      a_cause_sticky : assert (((cause_q & past_cause) == past_cause) && (!past_trip || trip_q));
      a_on_sticky : assert (!past_on || mon_on_q);
      a_locked_settings : assert (!past_lock || (mon_config_q == past_config));
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !rst) begin
      c_clock_trip : cover (!past_cause[CauseClockBit] && cause_q[CauseClockBit]);
      c_locked_on : cover (lock_q && !past_on && mon_on_q);
    end
  end

endmodule
