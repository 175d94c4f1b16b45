// icap_regs_checker: no interrupt without a capture; captures only from
// events, with the timestamp and level of the event clock, held until the
// next load; overrun only from an event while FULL; irq low after an
// acknowledge. A clock edge at time 0, before reset is applied, is never checked.
module icap_regs_checker
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                                clk,
    input logic                                rst,
    input logic [TimeWidth-1:0]                time_value,
    input logic [ CHANNELS-1:0]                event_valid,
    input logic [ CHANNELS-1:0]                event_level,
    input logic [ CHANNELS-1:0]                cap_lo_read,
    input logic [ CHANNELS-1:0]                ack_bits,
    input logic [ CHANNELS-1:0]                capture_load,
    input logic [ CHANNELS-1:0]                irq_q,
    input logic [ CHANNELS-1:0]                pending_q,
    input logic [ CHANNELS-1:0]                mask_q,
    input logic [ CHANNELS-1:0]                full_q,
    input logic [ CHANNELS-1:0]                overrun_q,
    input logic [ CHANNELS-1:0]                cap_level_q,
    input logic [ CHANNELS-1:0][TimeWidth-1:0] cap_q
);

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    a_irq_needs_pending :
    assert property (@(posedge clk) disable iff (rst || $time == 0)
      irq_q[n] |-> pending_q[n] && mask_q[n])
    else $error("icap_regs: channel %0d interrupt without a pending capture", n);

    a_irq_definition :
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
        !rst
    ) |-> irq_q[n] == (pending_q[n] && mask_q[n] && !$past(
        ack_bits[n]
    )))
    else $error("icap_regs: channel %0d interrupt differs from PENDING and MASK", n);

    a_pending_needs_capture :
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
        !rst
    ) && pending_q[n] && !$past(
        pending_q[n]
    ) |-> $past(
        capture_load[n]
    ) && full_q[n])
    else $error("icap_regs: channel %0d PENDING set without a capture", n);

    a_capture_from_event :
    assert property (@(posedge clk) disable iff (rst || $time == 0)
      capture_load[n] |-> event_valid[n] && (!full_q[n] || cap_lo_read[n]))
    else $error("icap_regs: channel %0d capture loaded without an event, or over an unread one", n);

    a_capture_value :
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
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
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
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
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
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
