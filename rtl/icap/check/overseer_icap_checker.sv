// overseer_icap_checker: each input reaches the debouncer only through its
// two-flop synchronizer. A clock edge at time 0, before reset, is never checked.
module overseer_icap_checker #(
    parameter int unsigned CHANNELS = 4
) (
    input logic                clk,
    input logic                rst,
    input logic [CHANNELS-1:0] cap_in,
    input logic [CHANNELS-1:0] cap_sync
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_input_crossing :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) ##2 cap_sync == $past(cap_in, 2))
  else $error("overseer_icap: input not through its two-flop synchronizer");

endmodule
