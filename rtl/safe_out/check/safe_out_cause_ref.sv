// safe_out_cause_ref: the causes of the safe state restated from the
// specification's cause table and readback compare rule, for the checker
// and the formal proof.
module safe_out_cause_ref
  import safe_out_pkg::*;
#(
    parameter int unsigned OUTPUTS = 8,
    parameter int unsigned FAULT_INPUTS = 2
) (
    input  logic                    safe_q,
    input  logic [   TimeWidth-1:0] settle_q,       // settle ticks
    input  logic [   TimeWidth-1:0] settle_time,
    input  logic                    pulse_q,
    input  logic [   SlotWidth-1:0] slot_q,
    input  logic [     OUTPUTS-1:0] out_q,
    input  logic [     OUTPUTS-1:0] readback_sync,
    input  logic                    wdt_trip_sync,
    input  logic                    lockstep_sync,
    input  logic                    safe_req_sync,
    input  logic                    sw_request,
    input  logic [FAULT_INPUTS-1:0] fault_sync,
    output logic [  CauseWidth-1:0] active,
    output logic [     OUTPUTS-1:0] rb_bits,
    output logic [     OUTPUTS-1:0] tp_bits
);

  logic               compared;
  logic [OUTPUTS-1:0] in_pulse;

  always_comb begin
    compared = (settle_q >= settle_time) && (safe_q || !safe_req_sync);
    in_pulse = '0;
    for (int unsigned bit_index = 0; bit_index < OUTPUTS; bit_index++) begin
      in_pulse[bit_index] = pulse_q && (slot_q == SlotWidth'(bit_index));
    end
    for (int unsigned bit_index = 0; bit_index < OUTPUTS; bit_index++) begin
      rb_bits[bit_index] = compared && !in_pulse[bit_index]
          && (readback_sync[bit_index] != out_q[bit_index]);
      tp_bits[bit_index] = compared && in_pulse[bit_index] && readback_sync[bit_index];
    end
    active                    = '0;
    active[CauseReadbackBit]  = rb_bits != '0;
    active[CauseTestPulseBit] = tp_bits != '0;
    active[CauseWdtTripBit]   = wdt_trip_sync;
    active[CauseLockstepBit]  = lockstep_sync;
    active[CauseSafeReqBit]   = safe_req_sync;
    active[CauseSoftwareBit]  = sw_request;
    active[CauseFaultBit]     = fault_sync != '0;
  end

endmodule
