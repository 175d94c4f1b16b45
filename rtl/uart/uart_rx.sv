// uart_rx: 8N1 receiver. 16x oversampling, 7-sample majority vote at mid-bit,
// false-start rejection, framing error, break and overrun flags. The line is
// synchronized here; every decision is taken on a baud tick.
module uart_rx
  import overseer_pkg::*;
(
    input logic             clk,
    input logic             rst,
    input logic             rx_line,  // asynchronous
          baud_tick_if.sink baud,
          uart_rx_if.source rx_out
);

  // Sampling point. The falling edge is seen on the first tick that samples
  // the synchronized line low; that tick is sample 0, so it lags the true
  // edge by 0..1 tick plus the 2..3 synchronizer clocks (0.15 tick at
  // BAUD_DIV 20). Samples 5..11 therefore sit 5..12.15 ticks into each bit:
  // the window is centred half a tick late, with 5 ticks of margin before
  // and 3.85 after. At the stop bit (bit 9) the window spans 149..156.15
  // ticks after the edge; a sender 2% fast ends its stop bit at 156.86 and
  // one 2% slow starts it at 146.94, so all 7 samples stay inside the bit,
  // and an isolated glitch of 3 samples is still outvoted.
  //
  // Stop tail. Hunting resumes right after stop sample 11, but line_active
  // stays high to the end of the stop bit: in idle, sample_idx keeps counting
  // to 15 and then parks at 0, which marks a quiet receiver. Hunting resumes
  // as if the last sample had been high, since the stop bit was voted 1: a
  // low glitch on stop sample 11 that runs into the next start bit must not
  // hide that start's falling edge.
  //
  // Re-arming. After a framing error or a break the receiver waits for
  // RearmHighSamples consecutive high samples (half a bit) before it looks
  // for a start edge again. A high pulse of up to 3 samples in a break cannot
  // re-arm it, and a low glitch on the returning line only delays re-arming.
  //
  // Glitch ahead of a start. A start bit cannot hold RestartHighSamples (4)
  // consecutive high samples, one more than the longest isolated glitch. A
  // falling edge after such a run, before the start vote, shows that the
  // first edge was a glitch on the idle line: that edge is dropped and the
  // new one becomes sample 0, instead of sampling the character up to half a
  // bit early.

  localparam int unsigned SampleIdxWidth = $clog2(OversampleRate);
  localparam int unsigned VoteCountWidth = $clog2(VoteWindow + 1);
  localparam int unsigned DataBits = 8;
  localparam int unsigned DataCountWidth = $clog2(DataBits);
  localparam int unsigned RearmHighSamples = 8;  // half a bit of high line
  localparam int unsigned RestartHighSamples = 4;  // longest isolated glitch + 1
  localparam int unsigned HighRunWidth = $clog2(RestartHighSamples + 1);

  localparam logic [SampleIdxWidth-1:0] SampleParked = SampleIdxWidth'(0);
  localparam logic [SampleIdxWidth-1:0] SampleAfterEdge = SampleIdxWidth'(1);
  localparam logic [SampleIdxWidth-1:0] SampleLast = SampleIdxWidth'(OversampleRate - 1);
  localparam logic [SampleIdxWidth-1:0] SampleVoteFirst = SampleIdxWidth'(VoteFirstSample);
  localparam logic [SampleIdxWidth-1:0] SampleVoteLast = SampleIdxWidth'(VoteLastSample);
  localparam logic [SampleIdxWidth-1:0] RearmRunLast = SampleIdxWidth'(RearmHighSamples - 1);
  localparam logic [VoteCountWidth-1:0] VoteHighMin = VoteCountWidth'(VoteThreshold);
  localparam logic [DataCountWidth-1:0] DataCountLast = DataCountWidth'(DataBits - 1);
  localparam logic [HighRunWidth-1:0] HighRunRestart = HighRunWidth'(RestartHighSamples);

  typedef enum logic [2:0] {
    RX_IDLE,   // waiting for a falling edge
    RX_START,  // start bit, checked by the vote
    RX_DATA,   // eight data bits, LSB first
    RX_STOP,   // stop bit
    RX_REARM   // after a framing error or break: waiting for a high line
  } rx_state_e;

  // ---------------------------------------------------------------------------
  // Line synchronizer; the reset value 1 reads as an idle line.
  // ---------------------------------------------------------------------------
  logic line_sync;

  sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_rx_sync (
      .clk     (clk),
      .rst     (rst),
      .async_in(rx_line),
      .sync_out(line_sync)
  );

  // ---------------------------------------------------------------------------
  // Bit timing and vote
  // ---------------------------------------------------------------------------
  rx_state_e                      state_q;
  rx_state_e                      state_d;
  logic      [SampleIdxWidth-1:0] sample_idx_q;  // index of the next tick's sample
  logic      [SampleIdxWidth-1:0] sample_idx_d;
  logic      [VoteCountWidth-1:0] vote_count_q;  // high samples so far in the window
  logic      [VoteCountWidth-1:0] vote_count_tick;  // its value after this tick
  logic      [DataCountWidth-1:0] data_count_q;
  logic      [DataCountWidth-1:0] data_count_d;
  logic      [      DataBits-1:0] shift_q;
  logic      [      DataBits-1:0] shift_d;
  logic      [  HighRunWidth-1:0] high_run_q;  // consecutive high samples in the start bit
  logic      [  HighRunWidth-1:0] high_run_d;
  logic                           prev_sample_q;
  logic                           prev_sample_d;
  logic                           line_active_q;
  logic                           line_active_d;

  logic                           in_window;
  logic                           vote_decide;
  logic                           bit_end;
  logic                           falling_edge;
  logic                           start_restart;
  logic      [VoteCountWidth-1:0] vote_count_with_sample;
  logic                           vote_high;

  // Character completion, to the output register
  logic                           char_done;
  logic                           char_framing_error;
  logic                           char_line_break;

  assign in_window = (sample_idx_q >= SampleVoteFirst) && (sample_idx_q <= SampleVoteLast);
  assign vote_decide = (sample_idx_q == SampleVoteLast);
  assign bit_end = (sample_idx_q == SampleLast);
  assign falling_edge = prev_sample_q && !line_sync;
  assign vote_count_with_sample = vote_count_q + VoteCountWidth'(line_sync);
  assign vote_high = (vote_count_with_sample >= VoteHighMin);
  assign start_restart = !line_sync && (high_run_q == HighRunRestart) &&
      (sample_idx_q <= SampleVoteLast);

  always_comb begin
    state_d            = state_q;
    sample_idx_d       = sample_idx_q;
    data_count_d       = data_count_q;
    shift_d            = shift_q;
    high_run_d         = high_run_q;
    prev_sample_d      = prev_sample_q;
    char_done          = 1'b0;
    char_framing_error = 1'b0;
    char_line_break    = 1'b0;
    if (baud.tick) begin
      // The sample index wraps from 15 to 0 at each bit boundary.
      sample_idx_d  = sample_idx_q + 1'b1;
      high_run_d    = '0;
      prev_sample_d = line_sync;
      unique case (state_q)
        RX_IDLE: begin
          // The stop tail counts on to sample 15, then the index parks at 0.
          if (falling_edge) begin
            state_d      = RX_START;
            sample_idx_d = SampleAfterEdge;
          end else if (sample_idx_q == SampleParked) begin
            sample_idx_d = SampleParked;
          end
        end
        RX_START: begin
          if (line_sync && (high_run_q != HighRunRestart)) begin
            high_run_d = high_run_q + 1'b1;
          end else if (line_sync) begin
            high_run_d = high_run_q;
          end
          if (start_restart) begin
            sample_idx_d = SampleAfterEdge;
          end else if (vote_decide && vote_high) begin
            // False start: quiet again at once, no stop tail. The start was
            // voted high, so hunting resumes as after a stop bit.
            state_d       = RX_IDLE;
            sample_idx_d  = SampleParked;
            prev_sample_d = 1'b1;
          end else if (bit_end) begin
            state_d      = RX_DATA;
            data_count_d = '0;
          end
        end
        RX_DATA: begin
          if (vote_decide) begin
            shift_d = {vote_high, shift_q[DataBits-1:1]};
          end
          if (bit_end) begin
            data_count_d = data_count_q + 1'b1;
            if (data_count_q == DataCountLast) begin
              state_d = RX_STOP;
            end
          end
        end
        RX_STOP: begin
          if (vote_decide) begin
            char_done = 1'b1;
            if (vote_high) begin
              // Hunt on as if the voted stop level were the last sample.
              state_d       = RX_IDLE;
              prev_sample_d = 1'b1;
            end else begin
              // Start and stop were voted low here; all-zero data makes it a break.
              state_d            = RX_REARM;
              sample_idx_d       = '0;
              char_line_break    = (shift_q == '0);
              char_framing_error = (shift_q != '0);
            end
          end
        end
        RX_REARM: begin
          // sample_idx counts the run of consecutive high samples here.
          if (!line_sync) begin
            sample_idx_d = '0;
          end else if (sample_idx_q == RearmRunLast) begin
            state_d      = RX_IDLE;
            sample_idx_d = SampleParked;
          end
        end
        default: begin
          state_d      = RX_IDLE;
          sample_idx_d = SampleParked;
        end
      endcase
    end
  end

  // The vote count outside the window holds; it restarts at each vote, in
  // idle and re-arming, and with the sample index on a restarted start.
  always_comb begin
    if (vote_decide || (state_q == RX_IDLE) || (state_q == RX_REARM) ||
        ((state_q == RX_START) && start_restart)) begin
      vote_count_tick = '0;
    end else if (in_window) begin
      vote_count_tick = vote_count_with_sample;
    end else begin
      vote_count_tick = vote_count_q;
    end
  end

  // Reset in front of D: the count is loaded on every tick and in reset, so
  // synthesis maps it to an enable flop that the reset enables and loads
  // with 0. Written as a reset over a tick enable, it became a plain flop on
  // sky130hd (no flop with a synchronous reset), the hold a path from Q that
  // the reset reached only through reconverging gates, and the gate-level
  // simulation kept a bit at X after reset. Same function.
  always_ff @(posedge clk) begin
    if (rst || baud.tick) begin
      vote_count_q <= rst ? '0 : vote_count_tick;
    end
  end

  assign line_active_d = (state_d != RX_IDLE) || (sample_idx_d != SampleParked);

  // prev_sample resets low: out of reset a start needs a tick that has seen
  // the line high, so a reset inside a character does not start on its
  // low bits. After a stop or a false start voted high it is set high (see
  // Stop tail); while re-arming it follows the line.
  always_ff @(posedge clk) begin
    if (rst) begin
      state_q       <= RX_IDLE;
      sample_idx_q  <= '0;
      data_count_q  <= '0;
      shift_q       <= '0;
      high_run_q    <= '0;
      prev_sample_q <= 1'b0;
      line_active_q <= 1'b0;
    end else begin
      state_q       <= state_d;
      sample_idx_q  <= sample_idx_d;
      data_count_q  <= data_count_d;
      shift_q       <= shift_d;
      high_run_q    <= high_run_d;
      prev_sample_q <= prev_sample_d;
      line_active_q <= line_active_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register: a beat holds, flags included, until taken. A character
  // or error that completes while it waits is lost and flags the next beat
  // delivered after it.
  // ---------------------------------------------------------------------------
  logic                valid_q;
  logic [DataBits-1:0] data_q;
  logic                framing_error_q;
  logic                line_break_q;
  logic                overrun_q;
  logic                overrun_pending_q;
  logic                beat_load;
  logic                beat_lost;

  assign beat_load = char_done && (!valid_q || rx_out.ready);
  assign beat_lost = char_done && valid_q && !rx_out.ready;

  always_ff @(posedge clk) begin
    if (rst) begin
      valid_q           <= 1'b0;
      data_q            <= '0;
      framing_error_q   <= 1'b0;
      line_break_q      <= 1'b0;
      overrun_q         <= 1'b0;
      overrun_pending_q <= 1'b0;
    end else begin
      if (beat_load) begin
        valid_q           <= 1'b1;
        data_q            <= shift_q;
        framing_error_q   <= char_framing_error;
        line_break_q      <= char_line_break;
        overrun_q         <= overrun_pending_q;
        overrun_pending_q <= 1'b0;
      end else if (rx_out.ready) begin
        valid_q <= 1'b0;
      end
      if (beat_lost) begin
        overrun_pending_q <= 1'b1;
      end
    end
  end

  assign rx_out.valid         = valid_q;
  assign rx_out.data          = data_q;
  assign rx_out.framing_error = framing_error_q;
  assign rx_out.line_break    = line_break_q;
  assign rx_out.overrun       = overrun_q;
  assign rx_out.line_active   = line_active_q;

endmodule
