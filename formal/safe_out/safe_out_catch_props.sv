// safe_out_catch_props: the safe request's capture flop, as immediate
// assertions for SymbiYosys: it is 1 in every step with the pin low, it
// falls only after a clock with the clear (the safe state holds the request
// and the synchronizer shows it) or the reset, and the synchronizer passes it
// on two edges later. So no request is dropped before it is in CAUSE.
module safe_out_catch_props (
    input logic clk,
    input logic rst,
    input logic pulse_n,
    input logic held,
    input logic capture_q,
    input logic clear,
    input logic caught
);

  logic past_valid = 1'b0;
  logic past2_valid = 1'b0;
  logic past_capture;
  logic past_capture2;
  logic past_release;
  logic past_held;
  logic past_rst;
  logic past_rst2;

  always_ff @(posedge clk) begin
    past_valid    <= 1'b1;
    past2_valid   <= past_valid;
    past_capture  <= capture_q;
    past_capture2 <= past_capture;
    past_release  <= clear || rst;
    past_held     <= held;
    past_rst      <= rst;
    past_rst2     <= past_rst;
  end

  always_comb begin
    a_set_while_low : assert (pulse_n || capture_q);
  end

  always_ff @(posedge clk) begin
    if (past_valid) begin
      a_held_until_clear : assert (!past_capture || capture_q || past_release);
      // End to end: outside reset, a capture falls only once the safe state
      // holds SAFE_REQ in CAUSE.
      a_dropped_only_when_held : assert (!past_capture || capture_q || past_rst || past_held);
      a_clear_rule : assert (clear == (held && caught));
    end
    if (past2_valid && !rst && !past_rst && !past_rst2) begin
      a_capture_crossing : assert (caught == past_capture2);
    end
  end

  // A one-step pulse (the pin low in one step only) is held afterwards.
  always_ff @(posedge clk) begin
    if (past_valid && !rst) begin
      c_short_pulse : cover (pulse_n && capture_q && !caught);
      c_cleared : cover (past_capture && !capture_q && !rst);
    end
  end

endmodule
