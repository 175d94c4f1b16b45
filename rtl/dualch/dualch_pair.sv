// dualch_pair: the state machine of one channel pair (WAIT_DEMAND, READY,
// RELEASED, FAULT) with its discrepancy timer, the supervision of its manual
// reset button, the latched causes and the release and fault output flops.
module dualch_pair
  import dualch_pkg::*;
(
    input logic                   clk,
    input logic                   rst,
          dualch_timebase_if.user timebase,
          dualch_pair_if.pair     link
);

  dualch_state_e                  state_q;
  dualch_state_e                  state_next;
  logic                           demand_seen_q;
  logic          [CauseWidth-1:0] cause_q;
  logic          [TimerWidth-1:0] disc_count_q;
  logic          [TimerWidth-1:0] hold_count_q;
  logic                           btn_prev_q;
  logic                           press_armed_q;
  logic                           release_q;
  logic                           fault_q;

  logic                           enabled;
  logic                           antivalent;
  logic                           manual;
  logic                           in_fault;
  logic                           ok;
  logic                           demand;
  logic                           discrepant;
  logic                           btn;
  logic                           disc_counting;
  logic                           disc_fault;
  logic                           supervised;
  logic                           stuck_fault;
  logic                           press_end;
  logic                           valid_press_end;
  logic                           short_press;
  logic                           start_ok;
  logic                           fault_condition;
  logic                           clear_ok;
  logic          [CauseWidth-1:0] cause_set;

  assign enabled         = link.pair_config.enable;
  assign antivalent      = link.pair_config.antivalent;
  assign manual          = link.pair_config.start_manual;
  assign in_fault        = (state_q == StateFault);
  assign ok              = channels_ok(link.level_a, link.level_b, antivalent);
  assign demand          = channels_demand(link.level_a, link.level_b, antivalent);
  assign discrepant      = channels_discrepant(link.level_a, link.level_b, antivalent);
  assign btn             = link.level_btn;

  // Discrepancy: tolerated for DISC_TIME ticks of an unbroken discrepant run.
  // Compared with >=, so a DISC_TIME lowered below a running count faults at
  // the next tick instead of letting the count run to its wrap.
  assign disc_counting   = enabled && !in_fault && discrepant;
  assign disc_fault      = disc_counting && timebase.tick && (disc_count_q >= link.disc_time);

  // Manual reset button: supervised only with START = 1 and ENABLE = 1 and
  // outside FAULT. A press held beyond RST_MAX ticks is a stuck fault; a
  // press shorter than RST_MIN ticks is counted and ignored.
  assign supervised      = enabled && manual && !in_fault;
  assign stuck_fault     = supervised && btn && timebase.tick && (hold_count_q >= link.rst_max);
  assign press_end       = supervised && !btn && btn_prev_q;
  assign valid_press_end = press_end && (hold_count_q >= link.rst_min);
  assign short_press     = press_end && (hold_count_q < link.rst_min);
  // A manual start needs a press that began and ended in READY with the
  // channels OK: a button pressed before the channels closed never restarts.
  assign start_ok        = !manual || (valid_press_end && press_armed_q);

  assign fault_condition = disc_fault || stuck_fault;
  assign clear_ok        = in_fault && link.clear && demand_seen_q && !btn;

  always_comb begin
    cause_set = '0;
    cause_set[CauseDiscrepancyBit] = disc_fault && !antivalent;
    cause_set[CauseAntivalenceBit] = disc_fault && antivalent;
    cause_set[CauseResetStuckBit] = stuck_fault;
  end

  // The rows of the chapter's state table: the per-state moves first, then
  // the rows that take precedence over them (disable or a configuration
  // write, then a fault condition, which never holds in FAULT).
  always_comb begin
    state_next = state_q;
    unique case (state_q)
      StateFault: begin
        if (clear_ok) begin
          state_next = StateReady;
        end
      end
      StateWaitDemand: begin
        if (demand) begin
          state_next = StateReady;
        end
      end
      StateReady: begin
        if (ok && start_ok) begin
          state_next = StateReleased;
        end
      end
      StateReleased: begin
        if (!ok) begin
          state_next = StateWaitDemand;
        end
      end
    endcase
    if (!in_fault && (!enabled || link.config_write)) begin
      state_next = StateWaitDemand;
    end
    if (fault_condition) begin
      state_next = StateFault;
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      state_q       <= StateWaitDemand;
      demand_seen_q <= 1'b0;
      cause_q       <= '0;
      release_q     <= 1'b0;
      fault_q       <= 1'b0;
    end else begin
      state_q <= state_next;
      if (in_fault) begin
        demand_seen_q <= !clear_ok && (demand_seen_q || demand);
      end else if (fault_condition) begin
        demand_seen_q <= 1'b0;
      end
      if (clear_ok) begin
        cause_q <= '0;
      end else if (fault_condition) begin
        cause_q <= cause_q | cause_set;
      end
      // Own flops rather than a decode of STATE, so the outputs cannot
      // glitch when both state bits change (READY to RELEASED).
      release_q <= (state_next == StateReleased);
      fault_q   <= (state_next == StateFault);
    end
  end

  // The timers are cleared on the way into FAULT as well as in it; nothing
  // reads them there, and a clear leaves FAULT with both at 0.
  always_ff @(posedge clk) begin
    if (rst) begin
      disc_count_q  <= '0;
      hold_count_q  <= '0;
      btn_prev_q    <= 1'b0;
      press_armed_q <= 1'b0;
    end else begin
      if (!disc_counting || fault_condition) begin
        disc_count_q <= '0;
      end else if (timebase.tick) begin
        disc_count_q <= disc_count_q + 1'b1;
      end
      if (!supervised || !btn || fault_condition) begin
        hold_count_q <= '0;
      end else if (timebase.tick) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
      btn_prev_q <= btn;
      press_armed_q <= supervised && btn && (state_q == StateReady) && ok
          && (press_armed_q || !btn_prev_q);
    end
  end

  assign link.state        = state_q;
  assign link.demand_seen  = demand_seen_q;
  assign link.ok           = ok;
  assign link.demand       = demand;
  assign link.discrepant   = discrepant;
  assign link.cause        = cause_q;
  assign link.state_change = (state_next != state_q);
  assign link.short_press  = short_press;
  assign link.release_out  = release_q;
  assign link.fault_out    = fault_q;

endmodule
