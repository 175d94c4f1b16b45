// icap_regs_props: no interrupt without a capture, as clocked immediate
// assertions for SymbiYosys, bound into icap_regs: irq only with PENDING and
// MASK; PENDING rises only with a capture load, and FULL is then 1; a load
// only from an event, with that clock's TIME and level; OVERRUN only from an
// event on an unread capture, which it leaves unchanged; event_irq is
// FIFO-not-empty and EVENT_MASK; an EVENT_0 read latches the popped entry's
// timestamp, and the latch holds otherwise.
module icap_regs_props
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

  logic                                      past_valid = 1'b0;
  logic                                      past_rst;
  logic [CaptureWidth-1:0]                   past_time;
  logic                                      past_event0_read;
  logic [   TimeWidth-1:0]                   past_head_timestamp;
  logic [   TimeWidth-1:0]                   past_entry_latch;
  logic [    CHANNELS-1:0]                   past_event_level;
  logic [    CHANNELS-1:0]                   past_ack;
  logic [    CHANNELS-1:0]                   past_load;
  logic [    CHANNELS-1:0]                   past_pending;
  logic [    CHANNELS-1:0]                   past_overrun;
  logic [    CHANNELS-1:0]                   past_overrun_event;
  logic [    CHANNELS-1:0]                   past_cap_level;
  logic [    CHANNELS-1:0][CaptureWidth-1:0] past_cap;

  always_ff @(posedge clk) begin
    past_valid          <= 1'b1;
    past_rst            <= rst;
    past_time           <= time_value;
    past_event_level    <= event_level;
    past_ack            <= ack_bits;
    past_load           <= capture_load;
    past_pending        <= pending_q;
    past_overrun        <= overrun_q;
    past_overrun_event  <= event_valid & full_q & ~cap_lo_read;
    past_cap_level      <= cap_level_q;
    past_cap            <= cap_q;
    past_event0_read    <= event0_read;
    past_head_timestamp <= fifo_not_empty ? head_timestamp : '0;
    past_entry_latch    <= entry_latch_q;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_irq_needs_pending : assert ((irq_q & ~(pending_q & mask_q)) == '0);
      a_irq_definition : assert (irq_q == (pending_q & mask_q & ~past_ack));
      a_pending_needs_capture : assert ((pending_q & ~past_pending & ~(past_load & full_q)) == '0);
      a_capture_from_event :
      assert ((capture_load & ~(event_valid & (~full_q | cap_lo_read))) == '0);
      a_overrun_source : assert ((overrun_q & ~past_overrun & ~past_overrun_event) == '0);
      a_level_loaded : assert (((cap_level_q ^ past_event_level) & past_load) == '0);
      a_level_held : assert (((cap_level_q ^ past_cap_level) & ~past_load) == '0);
      a_event_irq_definition : assert (event_irq_q == (fifo_not_empty && event_mask_q));
      a_entry_latched : assert (!past_event0_read || (entry_latch_q == past_head_timestamp));
      a_entry_held : assert (past_event0_read || (entry_latch_q == past_entry_latch));
    end
  end

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    always_ff @(posedge clk) begin
      if (past_valid && !past_rst && !rst) begin
        a_capture_value : assert (!past_load[n] || (cap_q[n] == past_time));
        a_capture_held : assert (past_load[n] || (cap_q[n] == past_cap[n]));
      end
    end
  end

endmodule
