// safe_out_ctrl: safe state and causes, command and output register, the
// prescaled settle timer and readback compare, and the test-pulse slot
// scheduler of overseer_safe_out. All inputs are already synchronized to clk.
module safe_out_ctrl
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input  logic                               clk,
    input  logic                               rst,
    input  logic            [     OUTPUTS-1:0] readback_sync,
    input  logic                               wdt_trip_sync,
    input  logic                               lockstep_sync,
    input  logic                               safe_req_sync,  // active high: the caught request
    input  logic            [FAULT_INPUTS-1:0] fault_sync,
    output logic                               safe_req_held,  // the safe state holds the request
           safe_out_if.ctrl                    link,
    output logic            [     OUTPUTS-1:0] out_q
);

  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(OUTPUTS - 1);

  logic                               safe_q;
  logic            [  CauseWidth-1:0] cause_q;
  logic            [FAULT_INPUTS-1:0] fault_cause_q;
  logic            [     OUTPUTS-1:0] rb_fault_q;
  logic            [     OUTPUTS-1:0] tp_fault_q;
  logic            [     OUTPUTS-1:0] command_q;
  safe_out_timer_t                    settle_q;
  logic            [   SlotWidth-1:0] slot_q;
  safe_out_timer_t                    slot_timer_q;
  logic                               pulse_q;
  safe_out_timer_t                    pulse_timer_q;

  logic            [   TimeWidth-1:0] width_ticks;
  logic            [   TimeWidth-1:0] period_ticks;
  logic                               settled;
  logic            [     OUTPUTS-1:0] eligible;
  logic                               compare_on;
  logic            [     OUTPUTS-1:0] pulse_bits;
  logic            [     OUTPUTS-1:0] mismatch;
  logic            [     OUTPUTS-1:0] rb_mismatch;
  logic            [     OUTPUTS-1:0] tp_mismatch;
  logic            [  CauseWidth-1:0] active;
  logic                               enter_safe;
  logic                               leave_safe;
  logic                               safe_d;
  logic            [   SlotWidth-1:0] slot_after;
  logic                               pulse_done;
  logic                               slot_due;
  logic                               pulse_start;
  logic            [     OUTPUTS-1:0] command_d;
  logic                               pulse_d;
  safe_out_timer_t                    pulse_timer_d;
  logic            [   SlotWidth-1:0] slot_d;
  safe_out_timer_t                    slot_timer_d;
  logic            [     OUTPUTS-1:0] out_d;
  safe_out_timer_t                    settle_d;

  // The output bit of a slot.
  function automatic logic [OUTPUTS-1:0] slot_bit(input logic [SlotWidth-1:0] slot);
    return OUTPUTS'(1) << slot;
  endfunction

  // The prescale count wraps at PRESCALE, or above it after PRESCALE was
  // lowered while the timer counted.
  function automatic logic tick_due(input logic [TimeWidth-1:0] count,
                                    input logic [TimeWidth-1:0] prescale);
    return count >= prescale;
  endfunction

  // One clock of a timer: a tick when the prescale count wraps; the tick
  // count stops at its maximum.
  function automatic safe_out_timer_t timer_step(input safe_out_timer_t timer,
                                                 input logic [TimeWidth-1:0] prescale);
    safe_out_timer_t next;
    next = timer;
    if (tick_due(timer.prescale, prescale)) begin
      next.prescale = '0;
      if (timer.ticks != '1) begin
        next.ticks = timer.ticks + TimeWidth'(1);
      end
    end else begin
      next.prescale = timer.prescale + TimeWidth'(1);
    end
    return next;
  endfunction

  // Whether the clock that a timer is in is at least `length` ticks minus
  // one clock from the timer's start: ticks completed by the end of it.
  function automatic logic timer_reached(input safe_out_timer_t timer,
                                         input logic [TimeWidth-1:0] prescale,
                                         input logic [TimeWidth-1:0] length);
    return ({1'b0, timer.ticks} + {16'd0, tick_due(timer.prescale, prescale)}) >= {1'b0, length};
  endfunction

  // A width or slot length of 0 counts as 1 tick.
  assign width_ticks = (link.timing.width == '0) ? TimeWidth'(1) : link.timing.width;
  assign period_ticks = (link.timing.period == '0) ? TimeWidth'(1) : link.timing.period;

  // Readback compare: only once the settle timer has run out, and not while
  // the gates already force a safe request that out_q has yet to follow.
  assign settled = settle_q.ticks >= link.timing.settle;
  assign compare_on = settled && !(safe_req_sync && !safe_q);
  assign pulse_bits = pulse_q ? slot_bit(slot_q) : '0;
  assign mismatch = compare_on ? (readback_sync ^ out_q) : '0;
  assign rb_mismatch = mismatch & ~pulse_bits;
  assign tp_mismatch = mismatch & pulse_bits;

  always_comb begin
    active                    = '0;
    active[CauseReadbackBit]  = |rb_mismatch;
    active[CauseTestPulseBit] = |tp_mismatch;
    active[CauseWdtTripBit]   = wdt_trip_sync;
    active[CauseLockstepBit]  = lockstep_sync;
    active[CauseSafeReqBit]   = safe_req_sync;
    active[CauseSoftwareBit]  = link.sw_request;
    active[CauseFaultBit]     = |fault_sync;
  end

  // A cause always wins over an unlock in the same clock.
  assign enter_safe = active != '0;
  assign leave_safe = safe_q && link.unlock && !enter_safe;
  assign safe_d = enter_safe || (safe_q && !leave_safe);

  // Test-pulse scheduler, counting ticks of the prescaler.
  assign slot_after = (slot_q == LastSlot) ? '0 : slot_q + SlotWidth'(1);
  assign pulse_done = pulse_q && settled && timer_reached(
      pulse_timer_q, link.timing.prescale, width_ticks
  );
  assign slot_due = !pulse_q && timer_reached(slot_timer_q, link.timing.prescale, period_ticks);
  assign eligible = command_q & link.tp_enable;
  assign pulse_start = slot_due && ((eligible & slot_bit(slot_after)) != '0);

  always_comb begin
    command_d     = command_q;
    pulse_d       = pulse_q;
    pulse_timer_d = pulse_timer_q;
    slot_d        = slot_q;
    slot_timer_d  = slot_timer_q;
    // The scheduler is held, and commands ignored, in the safe state and at
    // the edges that enter or leave it.
    if (safe_d || safe_q) begin
      command_d     = SAFE_VALUE;
      pulse_d       = 1'b0;
      pulse_timer_d = '0;
      slot_d        = LastSlot;
      slot_timer_d  = '0;
    end else begin
      if (link.command_write) begin
        command_d = link.command_data;
      end
      if (pulse_done) begin
        pulse_d = 1'b0;
      end else if (pulse_q) begin
        pulse_timer_d = timer_step(pulse_timer_q, link.timing.prescale);
      end
      if (slot_due) begin
        slot_d       = slot_after;
        slot_timer_d = '0;
        if (pulse_start) begin
          pulse_d       = 1'b1;
          pulse_timer_d = '0;
        end
      end else begin
        slot_timer_d = timer_step(slot_timer_q, link.timing.prescale);
      end
    end
  end

  assign out_d = safe_d ? SAFE_VALUE : command_d & ~(pulse_d ? slot_bit(slot_d) : '0);

  // The settle timer restarts at every change of the output register and
  // holds once settled.
  always_comb begin
    if (out_d != out_q) begin
      settle_d = '0;
    end else if (settled) begin
      settle_d = settle_q;
    end else begin
      settle_d = timer_step(settle_q, link.timing.prescale);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      safe_q        <= 1'b1;
      cause_q       <= ResetCause;
      fault_cause_q <= '0;
      rb_fault_q    <= '0;
      tp_fault_q    <= '0;
      command_q     <= SAFE_VALUE;
      out_q         <= SAFE_VALUE;
      settle_q      <= '0;
      slot_q        <= LastSlot;
      slot_timer_q  <= '0;
      pulse_q       <= 1'b0;
      pulse_timer_q <= '0;
    end else begin
      safe_q        <= safe_d;
      command_q     <= command_d;
      out_q         <= out_d;
      settle_q      <= settle_d;
      slot_q        <= slot_d;
      slot_timer_q  <= slot_timer_d;
      pulse_q       <= pulse_d;
      pulse_timer_q <= pulse_timer_d;
      if (leave_safe) begin
        cause_q       <= '0;
        fault_cause_q <= '0;
        rb_fault_q    <= '0;
        tp_fault_q    <= '0;
      end else begin
        cause_q       <= cause_q | active;
        fault_cause_q <= fault_cause_q | fault_sync;
        rb_fault_q    <= rb_fault_q | rb_mismatch;
        tp_fault_q    <= tp_fault_q | tp_mismatch;
      end
    end
  end

  // The capture of a short safe request may clear once this holds it.
  assign safe_req_held     = safe_q && cause_q[CauseSafeReqBit];

  assign link.safe         = safe_q;
  assign link.active       = active;
  assign link.cause        = cause_q;
  assign link.fault_active = fault_sync;
  assign link.fault_cause  = fault_cause_q;
  assign link.settled      = settled;
  assign link.pulse        = pulse_q;
  assign link.command      = command_q;
  assign link.drive        = out_q;
  assign link.readback     = readback_sync;
  assign link.rb_fault     = rb_fault_q;
  assign link.tp_fault     = tp_fault_q;

endmodule
