// icap_regs_checker: no interrupt without a capture; captures only from
// events, with the timestamp and level of the event clock, held until the
// next load; overrun only from an event while FULL; irq low after an
// acknowledge; event_irq is FIFO-not-empty and its mask; an EVENT_0 read
// latches the popped entry's timestamp, held until the next such read.
// A clock edge at time 0, before reset is applied, is never checked.
module icap_regs_checker
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                                      clk,
    input logic                                      rst,
    input logic [CaptureWidth-1:0]                   time_value,
    input logic [    CHANNELS-1:0]                   event_valid,
    input logic [    CHANNELS-1:0]                   event_level,
    input logic [    CHANNELS-1:0]                   cap_lo_read,
    input logic [    CHANNELS-1:0]                   ack_bits,
    input logic [    CHANNELS-1:0]                   capture_load,
    input logic [    CHANNELS-1:0]                   irq_q,
    input logic [    CHANNELS-1:0]                   pending_q,
    input logic [    CHANNELS-1:0]                   mask_q,
    input logic [    CHANNELS-1:0]                   full_q,
    input logic [    CHANNELS-1:0]                   overrun_q,
    input logic [    CHANNELS-1:0]                   cap_level_q,
    input logic [    CHANNELS-1:0][CaptureWidth-1:0] cap_q,
    input logic                                      event0_read,
    input logic                                      fifo_not_empty,
    input logic [   TimeWidth-1:0]                   head_timestamp,
    input logic [   TimeWidth-1:0]                   entry_latch_q,
    input logic                                      event_mask_q,
    input logic                                      event_irq_q
);

  // Random initial state: a clock edge can come before the reset has reached
  // the flops (a copy whose reset input starts asserted without an edge), so
  // checking starts only once the reset has been seen at a clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_event_irq_definition :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> event_irq_q == (fifo_not_empty && event_mask_q))
  else $error("icap_regs: event_irq differs from FIFO-not-empty and EVENT_MASK");

  a_entry_latched :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && $past(
      event0_read
  ) |-> entry_latch_q == $past(
      fifo_not_empty ? head_timestamp : '0
  ))
  else $error("icap_regs: an EVENT_0 read did not latch the popped entry's timestamp");

  a_entry_held :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) && !$past(
      event0_read
  ) |-> entry_latch_q == $past(
      entry_latch_q
  ))
  else $error("icap_regs: the entry latch changed without an EVENT_0 read");

  c_pop_empty :
  cover property (@(posedge clk) disable iff (rst) event0_read && !fifo_not_empty);

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    a_irq_needs_pending :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      irq_q[n] |-> pending_q[n] && mask_q[n])
    else $error("icap_regs: channel %0d interrupt without a pending capture", n);

    a_irq_definition :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) |-> irq_q[n] == (pending_q[n] && mask_q[n] && !$past(
        ack_bits[n]
    )))
    else $error("icap_regs: channel %0d interrupt differs from PENDING and MASK", n);

    a_pending_needs_capture :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && pending_q[n] && !$past(
        pending_q[n]
    ) |-> $past(
        capture_load[n]
    ) && full_q[n])
    else $error("icap_regs: channel %0d PENDING set without a capture", n);

    a_capture_from_event :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      capture_load[n] |-> event_valid[n] && (!full_q[n] || cap_lo_read[n]))
    else $error("icap_regs: channel %0d capture loaded without an event, or over an unread one", n);

    a_capture_value :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && $past(
        capture_load[n]
    ) |-> cap_q[n] == $past(
        time_value
    ) && cap_level_q[n] == $past(
        event_level[n]
    ))
    else $error("icap_regs: channel %0d capture is not the event's timestamp and level", n);

    a_capture_held :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && !$past(
        capture_load[n]
    ) |-> cap_q[n] == $past(
        cap_q[n]
    ) && cap_level_q[n] == $past(
        cap_level_q[n]
    ))
    else $error("icap_regs: channel %0d held capture changed", n);

    a_overrun_source :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
        !rst
    ) && overrun_q[n] && !$past(
        overrun_q[n]
    ) |-> $past(
        event_valid[n] && full_q[n] && !cap_lo_read[n]
    ))
    else $error("icap_regs: channel %0d OVERRUN set without an event on a full capture", n);

    c_capture :
    cover property (@(posedge clk) disable iff (rst) capture_load[n]);
    c_overrun :
    cover property (@(posedge clk) disable iff (rst) event_valid[n] && full_q[n] && !cap_lo_read[n]);
    c_read_and_load :
    cover property (@(posedge clk) disable iff (rst) capture_load[n] && cap_lo_read[n]);
    c_ack_and_load :
    cover property (@(posedge clk) disable iff (rst) capture_load[n] && ack_bits[n]);
  end

endmodule
