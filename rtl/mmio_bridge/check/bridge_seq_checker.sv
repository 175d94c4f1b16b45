// bridge_seq_checker: one register-port strobe per command and only in
// ISSUE, every field strobe followed by its WAIT clock, retries only after a
// lost pulse and at most RETRY_LIMIT of them, a bounded busy time, and a
// status byte that matches the command and its outcome.
// Nothing is checked before the first edge in reset.
module bridge_seq_checker
  import mmio_bridge_pkg::*;
#(
    parameter int unsigned CMD_INDEX   = 8,
    parameter int unsigned RDATA_INDEX = 9,
    parameter int unsigned TARGETS     = 4,
    parameter int unsigned RETRY_LIMIT = 3
) (
    input logic                                  clk,
    input logic                                  rst,
    input bridge_state_e                         state_q,
    input logic          [                  7:0] cmd_q,
    input logic          [TargetSelectWidth-1:0] target,
    input logic          [                  7:0] rdata_q,
    input logic          [  RetryCountWidth-1:0] retry_q,
    input logic                                  lost_q,
    input logic                                  cmd_event,
    input logic          [                  7:0] cmd_value,
    input logic          [                  4:0] field_addr,
    input logic          [                  7:0] field_data,
    input logic                                  field_strobe,
    input logic                                  field_lost,
    input logic                                  bus_write,
    input logic                                  bus_read,
    input logic          [                  7:0] bus_rdata,
    input logic                                  status_lost
);

  // Checked from the second edge after the first edge in reset (check_start).
  bit started;
  check_start u_check_start (
      .clk    (clk),
      .rst    (rst),
      .started(started)
  );

  localparam int unsigned BusyMax = 1 + 4 * (RETRY_LIMIT + 1);

  logic       command_ok;
  logic       event_while_busy;  // a CMD event since the command started
  logic [7:0] busy_clocks;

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

  a_one_strobe :
  assert property (@(posedge clk) disable iff (rst || !started) !(bus_write && bus_read))
  else $error("bridge_seq: write and read strobes together");

  a_strobe_in_issue :
  assert property (@(posedge clk) disable iff (rst || !started)
    (bus_write || bus_read) |-> (state_q == StateIssue) && command_ok)
  else $error("bridge_seq: target strobe outside ISSUE or for a bad command");

  a_strobe_per_command :
  assert property (@(posedge clk) disable iff (rst || !started)
    (state_q == StateIssue) && command_ok |-> (bus_write == (cmd_q == CmdWrite))
      && (bus_read == (cmd_q == CmdRead)))
  else $error("bridge_seq: a good command without its strobe");

  a_command_latched :
  assert property (@(posedge clk) disable iff (rst || !started)
    (state_q == StateIdle) && cmd_event |=> (state_q == StateIssue) && (cmd_q == $past(
      cmd_value
  )))
  else $error("bridge_seq: CMD event not taken in IDLE");

  a_field_strobe_states :
  assert property (@(posedge clk) disable iff (rst || !started)
    field_strobe == ((state_q == StateDataStrobe) || (state_q == StateStatusStrobe)))
  else $error("bridge_seq: field strobe outside a STROBE state");

  // Mirror of formal/mmio_bridge/bridge_state.sby: only named states after reset.
  a_state_named :
  assert property (@(posedge clk) disable iff (rst || !started)
    (state_q == StateIdle) || (state_q == StateIssue) || (state_q == StateDataStrobe)
      || (state_q == StateDataWait) || (state_q == StateStatusStrobe)
      || (state_q == StateStatusWait))
  else $error("bridge_seq: state register outside the named states");

  a_strobe_then_wait :
  assert property (@(posedge clk) disable iff (rst || !started)
    field_strobe |=> !field_strobe
      && ((state_q == StateDataWait) || (state_q == StateStatusWait)))
  else $error("bridge_seq: field strobe not followed by its WAIT clock");

  a_retry_after_lost :
  assert property (@(posedge clk) disable iff (rst || !started)
    ((state_q == StateDataStrobe) && ($past(
      state_q
  ) == StateDataWait)) || ((state_q == StateStatusStrobe) && ($past(
      state_q
  ) == StateStatusWait)) |-> $past(
      field_lost
  ))
  else $error("bridge_seq: field write repeated without a lost pulse");

  a_retry_bounded :
  assert property (@(posedge clk) disable iff (rst || !started) 32'(retry_q) <= RETRY_LIMIT)
  else $error("bridge_seq: more than RETRY_LIMIT retries");

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (rst || !started) 32'(busy_clocks) <= BusyMax)
  else $error("bridge_seq: command takes longer than 1 + 4 x (RETRY_LIMIT + 1) clocks");

  a_ends_after_status :
  assert property (@(posedge clk) disable iff (rst || !started) (state_q == StateIdle) && ($past(
      state_q
  ) != StateIdle) |-> $past(
      state_q
  ) == StateStatusWait)
  else $error("bridge_seq: command ended without a status write");

  a_data_write :
  assert property (@(posedge clk) disable iff (rst || !started)
    state_q == StateDataStrobe |-> (field_addr == MmioFirst + 5'(RDATA_INDEX))
      && (field_data == rdata_q))
  else $error("bridge_seq: RDATA write to the wrong register or with the wrong byte");

  a_rdata_captured :
  assert property (@(posedge clk) disable iff (rst || !started) bus_read |=> rdata_q == $past(
      bus_rdata
  ))
  else $error("bridge_seq: read data not captured in the read strobe's clock");

  a_status_byte :
  assert property (@(posedge clk) disable iff (rst || !started)
    state_q == StateStatusStrobe |-> (field_addr == MmioFirst + 5'(CMD_INDEX))
      && field_data[StatusDoneBit] && (field_data[StatusBadCmdBit] == !command_ok)
      && (field_data[StatusLostBit] == lost_q)
      && (field_data[StatusOverrunBit] == (event_while_busy || cmd_event))
      && (field_data[3:0] == '0))
  else $error("bridge_seq: status byte does not match the command");

  a_lost_after_last_retry :
  assert property (@(posedge clk) disable iff (rst || !started) $rose(
      lost_q
  ) |-> $past(
      (state_q == StateDataWait) && field_lost && (32'(retry_q) == RETRY_LIMIT)
  ))
  else $error("bridge_seq: LOST without RETRY_LIMIT + 1 losses");

  a_status_lost_after_last_retry :
  assert property (@(posedge clk) disable iff (rst || !started) status_lost |-> $past(
      (state_q == StateStatusWait) && field_lost && (32'(retry_q) == RETRY_LIMIT)
  ))
  else $error("bridge_seq: status_lost without RETRY_LIMIT + 1 losses");

  c_read :
  cover property (@(posedge clk) disable iff (rst) bus_read);
  c_write :
  cover property (@(posedge clk) disable iff (rst) bus_write);
  c_bad_command :
  cover property (@(posedge clk) disable iff (rst) (state_q == StateIssue) && !command_ok);
  c_retry :
  cover property (@(posedge clk) disable iff (rst) (state_q == StateDataWait) && field_lost);
  c_overrun :
  cover property (@(posedge clk) disable iff (rst) (state_q != StateIdle) && cmd_event);
  c_status_lost :
  cover property (@(posedge clk) disable iff (rst) status_lost);

endmodule
