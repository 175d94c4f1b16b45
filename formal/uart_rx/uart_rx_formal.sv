// uart_rx_formal: proof harness of uart_rx with a free line, a free baud tick
// and a free output ready: when the seven samples of a vote window are one
// level except for a single run of up to three inverted samples, the bit is
// decided as that level (start: no false start; data: the shifted bit; stop:
// no framing error).
module uart_rx_formal
  import overseer_pkg::*;
(
    input logic clk,
    input logic rst,
    input logic rx_line,
    input logic tick,
    input logic ready
);

  baud_tick_if baud ();
  uart_rx_if rx_out ();

  assign baud.tick    = tick;
  assign rx_out.ready = ready;

  uart_rx u_uart_rx (
      .clk    (clk),
      .rst    (rst),
      .rx_line(rx_line),
      .baud   (baud),
      .rx_out (rx_out)
  );

  // The first clock is a reset clock; every clock after it is checked.
  logic first;
  logic checks_on;

  formal_reset u_formal_reset (
      .clk      (clk),
      .rst      (rst),
      .first    (first),
      .checks_on(checks_on)
  );

  // ---------------------------------------------------------------------------
  // The samples of the current vote window, as the receiver takes them
  // ---------------------------------------------------------------------------
  logic       sample;
  logic [3:0] sample_idx;
  logic       in_bit;
  logic       window_tick;
  logic       decide_tick;
  logic [6:0] window_samples;
  logic [5:0] earlier_samples_q;

  assign sample = u_uart_rx.line_sync;
  assign sample_idx = u_uart_rx.sample_idx_q;
  assign in_bit = u_uart_rx.u_state_probe.start ||
      u_uart_rx.u_state_probe.data || u_uart_rx.u_state_probe.stop;
  assign window_tick = tick && in_bit &&
      (32'(sample_idx) >= VoteFirstSample) && (32'(sample_idx) <= VoteLastSample);
  assign decide_tick = window_tick && (32'(sample_idx) == VoteLastSample);
  assign window_samples = {earlier_samples_q, sample};

  always_ff @(posedge clk) begin
    if (window_tick) earlier_samples_q <= {earlier_samples_q[4:0], sample};
  end

  // One contiguous run of one to three inverted samples, or none.
  function automatic logic one_short_run(input logic [6:0] inverted);
    logic found;
    found = (inverted == '0);
    for (int run = 1; run <= 3; run++) begin
      for (int first = 0; first + run <= 7; first++) begin
        if (inverted == 7'(((1 << run) - 1) << first)) found = 1'b1;
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // The decision, seen in the clock after the deciding tick
  // ---------------------------------------------------------------------------
  logic prev_valid_q;
  logic prev_decide_q;
  logic prev_clean_high_q;  // high, but for one run of up to three low samples
  logic prev_clean_low_q;  // low, but for one run of up to three high samples
  logic prev_start_q;
  logic prev_data_q;
  logic prev_stop_q;
  logic prev_restart_q;

  always_ff @(posedge clk) begin
    prev_valid_q      <= checks_on;
    prev_decide_q     <= decide_tick;
    prev_clean_high_q <= one_short_run(~window_samples);
    prev_clean_low_q  <= one_short_run(window_samples);
    prev_start_q      <= u_uart_rx.u_state_probe.start;
    prev_data_q       <= u_uart_rx.u_state_probe.data;
    prev_stop_q       <= u_uart_rx.u_state_probe.stop;
    prev_restart_q    <= u_uart_rx.start_restart;
  end

  logic decided_high;
  logic decided_low;
  assign decided_high = checks_on && prev_valid_q && prev_decide_q && prev_clean_high_q;
  assign decided_low  = checks_on && prev_valid_q && prev_decide_q && prev_clean_low_q;

  // A start bit voted high is a false start (back to hunting); a restart
  // after a glitch ahead of the start takes no decision.
  always_ff @(posedge clk) begin
    if (decided_high) begin
      a_start_high_kept :
      assert (!(prev_start_q && !prev_restart_q) || u_uart_rx.u_state_probe.idle);
      a_data_high_kept : assert (!prev_data_q || u_uart_rx.shift_q[7]);
      a_stop_high_kept : assert (!prev_stop_q || u_uart_rx.u_state_probe.idle);
    end
    if (decided_low) begin
      a_start_low_kept :
      assert (!(prev_start_q && !prev_restart_q) || u_uart_rx.u_state_probe.start);
      a_data_low_kept : assert (!prev_data_q || !u_uart_rx.shift_q[7]);
      a_stop_low_kept : assert (!prev_stop_q || u_uart_rx.u_state_probe.rearm);
    end
  end

endmodule
