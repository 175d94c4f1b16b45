// bridge_seq_ref: what the bridge's properties compare against, restated from
// the specification: whether the latched command is good, whether a CMD
// event came since the command started, and how long it has been busy.
// Used by the checker and by the formal proof.
module bridge_seq_ref
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned TARGETS = 4
) (
    input  logic                                  clk,
    input  logic                                  rst,
    input  bridge_state_e                         state_q,
    input  logic          [                  7:0] cmd_q,
    input  logic          [TargetSelectWidth-1:0] target,
    input  logic                                  cmd_event,
    output logic                                  command_ok,
    output logic                                  event_while_busy,
    output logic          [                  7:0] busy_clocks
);

  assign command_ok = ((cmd_q == CmdWrite) || (cmd_q == CmdRead)) && (32'(target) < TARGETS);

  always_ff @(posedge clk) begin
    if (rst || (state_q == StateIdle)) begin
      event_while_busy <= 1'b0;
      busy_clocks      <= '0;
    end else begin
      event_while_busy <= event_while_busy || cmd_event;
      if (busy_clocks != 8'hFF) begin
        busy_clocks <= busy_clocks + 1'b1;
      end
    end
  end

endmodule
