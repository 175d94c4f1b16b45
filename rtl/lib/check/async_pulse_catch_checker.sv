// async_pulse_catch_checker: the capture flop is 1 at every edge after a
// pin pulse of any width since the edge before, falls only at an edge after
// a clock with the clear or the reset, and the synchronized output is the
// capture two edges earlier.
// The first edge of a clock, which may come before reset reaches the flops,
// is never checked.
module async_pulse_catch_checker (
    input logic clk,
    input logic rst,
    input logic pulse_n,
    input logic capture_q,
    input logic clear,
    input logic caught
);

  // The first edge of a clock may come before reset has reached the flops.
  bit started;
  initial started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  // Falls of the pin, counted without a clock, so that a pulse between two
  // edges is seen by the check at the next edge.
  int unsigned pin_falls;
  int unsigned pin_falls_at_edge;
  initial pin_falls = 0;
  initial pin_falls_at_edge = 0;
  // Level-sensitive, so that the pin stays the flop's asynchronous set only
  // and is never sampled by a clocked process.
  logic pin_low;
  always @(pulse_n) begin
    pin_low = !pulse_n;
    if (!pulse_n) pin_falls = pin_falls + 1;
  end
  always @(posedge clk) pin_falls_at_edge <= pin_falls;

  a_set_by_pulse :
  assert property (@(posedge clk) disable iff (!started)
    (pin_low || (pin_falls != pin_falls_at_edge)) |-> capture_q)
  else $error("async_pulse_catch: a pin pulse did not set the capture flop");

  a_held_until_clear :
  assert property (@(posedge clk) disable iff (!started) $fell(capture_q) |-> $past(clear || rst))
  else $error("async_pulse_catch: capture dropped before the request was held");

  a_capture_crossing :
  assert property (@(posedge clk) disable iff (rst || !started) ##2 caught == $past(capture_q, 2))
  else $error("async_pulse_catch: capture not through its two-flop synchronizer");

  // A pulse that starts and ends between two edges, caught.
  c_short_pulse :
  cover property (@(posedge clk) disable iff (rst) pulse_n && $past(pulse_n) && $rose(capture_q));
  c_cleared :
  cover property (@(posedge clk) disable iff (rst) $fell(capture_q));

endmodule
