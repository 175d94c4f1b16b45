// mmio_bridge_checker: the target ports as a master drives them: at most one
// strobe in a clock over all targets, and none for a target the bridge does
// not have.
// Nothing is checked before the first edge in reset.
module mmio_bridge_checker #(
    parameter int unsigned TARGETS = 4
) (
    input logic               clk,
    input logic               rst,
    input logic [TARGETS-1:0] tgt_write,
    input logic [TARGETS-1:0] tgt_read
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  a_one_strobe :
  assert property (@(posedge clk) disable iff (rst || !started) $onehot0({tgt_write, tgt_read}))
  else $error("mmio_bridge: more than one target strobe in a clock");

  for (genvar target_index = 0; target_index < TARGETS; target_index++) begin : g_target
    c_write :
    cover property (@(posedge clk) disable iff (rst) tgt_write[target_index]);
    c_read :
    cover property (@(posedge clk) disable iff (rst) tgt_read[target_index]);
  end

endmodule
