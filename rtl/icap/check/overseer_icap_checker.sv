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

  a_input_crossing :
  assert property (@(posedge clk) disable iff (rst || $time == 0) ##2 cap_sync == $past(cap_in, 2))
  else $error("overseer_icap: input not through its two-flop synchronizer");

endmodule
