// bridge_seq_props: the bridge's command properties as clocked immediate
// assertions for SymbiYosys, bound into bridge_seq: every command ends with
// a status write within 1 + 4 x (RETRY_LIMIT + 1) clocks, target strobes only
// for a good command, retries only after a lost pulse, and a status byte
// that matches the command and its outcome.
module bridge_seq_props
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned CMD_INDEX   = 8,
    parameter int unsigned TARGETS     = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input logic                                  clk,
    input logic                                  rst,
    input bridge_state_e                         state_q,
    input logic          [                  7:0] cmd_q,
    input logic          [TargetSelectWidth-1:0] target,
    input logic                                  lost_q,
    input logic                                  cmd_event,
    input logic          [                  4:0] field_addr,
    input logic          [                  7:0] field_data,
    input logic                                  field_strobe,
    input logic                                  field_lost,
    input logic                                  bus_write,
    input logic                                  bus_read
);

  localparam int unsigned BusyMax = 1 + 4 * (RETRY_LIMIT + 1);

  logic                past_valid = 1'b0;
  logic                past_rst;
  bridge_state_e       past_state;
  logic                past_lost;
  logic                event_while_busy;
  logic          [7:0] busy_clocks;
  logic                command_ok;

  bridge_seq_ref #(
      .TARGETS(TARGETS)
  ) u_ref (
      .clk             (clk),
      .rst             (rst),
      .state_q         (state_q),
      .cmd_q           (cmd_q),
      .target          (target),
      .cmd_event       (cmd_event),
      .command_ok      (command_ok),
      .event_while_busy(event_while_busy),
      .busy_clocks     (busy_clocks)
  );

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst   <= rst;
    past_state <= state_q;
    past_lost  <= field_lost;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_busy_bounded : assert (32'(busy_clocks) <= BusyMax);
      a_strobe_in_issue :
      assert (!(bus_write || bus_read) || ((state_q == StateIssue) && command_ok));
      a_one_strobe : assert (!(bus_write && bus_read));
      a_ends_after_status :
      assert ((state_q != StateIdle) || (past_state == StateIdle) || (past_state == StateStatusWait));
      a_retry_after_lost :
      assert (!(((state_q == StateDataStrobe) && (past_state == StateDataWait))
          || ((state_q == StateStatusStrobe) && (past_state == StateStatusWait))) || past_lost);
      a_status_byte :
      assert ((state_q != StateStatusStrobe) || ((field_addr == MmioFirst + 5'(CMD_INDEX))
          && field_data[StatusDoneBit] && (field_data[StatusBadCmdBit] == !command_ok)
          && (field_data[StatusLostBit] == lost_q)
          && (field_data[StatusOverrunBit] == (event_while_busy || cmd_event))
          && (field_data[3:0] == '0)));
      a_strobe_states :
      assert (field_strobe == ((state_q == StateDataStrobe) || (state_q == StateStatusStrobe)));
    end
  end

endmodule
