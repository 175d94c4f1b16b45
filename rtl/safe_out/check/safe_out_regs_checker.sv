// safe_out_regs_checker: the unlock rule, ARMED only in the safe state,
// configuration written only in the safe state, COMMAND only outside it.
module safe_out_regs_checker
  import reg_port_pkg::*;
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8
) (
    input logic                                    clk,
    input logic                                    rst,
    input logic             [SafeOutAddrWidth-1:0] addr,
    input logic             [    RegDataWidth-1:0] wdata,
    input logic                                    write,
    input logic                                    armed_q,
    input safe_out_timing_t                        timing_q,
    input logic             [         OUTPUTS-1:0] tp_enable_q,
    input logic                                    safe,
    input logic                                    settled,
    input logic             [      CauseWidth-1:0] active,
    input logic                                    unlock,
    input logic                                    command_write
);

  // The first edge of a clock may come before reset has reached the flops.
  bit started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  a_unlock_rule :
  assert property (@(posedge clk) disable iff (rst || !started)
    unlock |-> write && (addr == RegKey) && (wdata == UnlockSecond) && armed_q && safe
      && settled && (active == '0))
  else $error("safe_out: unlock without armed key, settled readback and no active cause");

  a_armed_only_safe :
  assert property (@(posedge clk) disable iff (rst || !started) armed_q |-> safe)
  else $error("safe_out: ARMED outside the safe state");

  a_armed_by_first_key :
  assert property (@(posedge clk) disable iff (rst || !started) !armed_q ##1 armed_q |-> $past(
      write && (addr == RegKey) && (wdata == UnlockFirst) && (active == '0)
  ))
  else $error("safe_out: ARMED without the first key byte");

  a_config_only_safe :
  assert property (@(posedge clk) disable iff (rst || !started) !safe |=> (timing_q == $past(
      timing_q
  )) && (tp_enable_q == $past(
      tp_enable_q
  )))
  else $error("safe_out: configuration changed outside the safe state");

  a_command_only_outside_safe :
  assert property (@(posedge clk) disable iff (rst || !started) command_write |-> !safe)
  else $error("safe_out: COMMAND write taken in the safe state");

  c_wrong_first_key :
  cover property (@(posedge clk) disable iff (rst)
    safe && !armed_q && write && (addr == RegKey) && (wdata != UnlockFirst));
  c_wrong_second_key :
  cover property (@(posedge clk) disable iff (rst)
    armed_q && write && (addr == RegKey) && (wdata != UnlockSecond));
  c_key_refused_by_cause :
  cover property (@(posedge clk) disable iff (rst)
    armed_q && write && (addr == RegKey) && (wdata == UnlockSecond) && (active != '0));

endmodule
