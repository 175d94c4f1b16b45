// dualch_regs_props: LOCK and the interrupt as clocked immediate assertions
// for SymbiYosys, bound into dualch_regs: LOCK never falls; while locked no
// configuration write strobe and PRESCALE and every pair's configuration
// unchanged; PENDING set by every change, left only by an acknowledge;
// pair_irq is PENDING and MASK, low in the clock after an acknowledge.
module dualch_regs_props
  import dualch_pkg::*;
#(
    parameter int unsigned PAIRS = 2
) (
    input logic                                                  clk,
    input logic                                                  rst,
    input logic                                                  lock_q,
    input logic           [PrescaleWidth-1:0]                    prescale_q,
    input dualch_config_t [        PAIRS-1:0]                    config_q,
    input logic           [        PAIRS-1:0][DebounceWidth-1:0] debounce_q,
    input logic           [        PAIRS-1:0][   TimerWidth-1:0] disc_time_q,
    input logic           [        PAIRS-1:0][   TimerWidth-1:0] rst_min_q,
    input logic           [        PAIRS-1:0][   TimerWidth-1:0] rst_max_q,
    input logic           [        PAIRS-1:0]                    config_write,
    input logic           [        PAIRS-1:0]                    ack_bits,
    input logic           [        PAIRS-1:0]                    pending_q,
    input logic           [        PAIRS-1:0]                    mask_q,
    input logic           [        PAIRS-1:0]                    state_change,
    input logic           [        PAIRS-1:0]                    short_press,
    input logic           [        PAIRS-1:0]                    pair_irq
);

  logic                                                  past_valid = 1'b0;
  logic                                                  past_rst;
  logic                                                  past_lock;
  logic           [PrescaleWidth-1:0]                    past_prescale;
  dualch_config_t [        PAIRS-1:0]                    past_config;
  logic           [        PAIRS-1:0][DebounceWidth-1:0] past_debounce;
  logic           [        PAIRS-1:0][   TimerWidth-1:0] past_disc_time;
  logic           [        PAIRS-1:0][   TimerWidth-1:0] past_rst_min;
  logic           [        PAIRS-1:0][   TimerWidth-1:0] past_rst_max;
  logic           [        PAIRS-1:0]                    past_ack;
  logic           [        PAIRS-1:0]                    past_kept;
  logic           [        PAIRS-1:0]                    past_event;

  always_ff @(posedge clk) begin
    past_valid     <= 1'b1;
    past_rst       <= rst;
    past_lock      <= lock_q;
    past_prescale  <= prescale_q;
    past_config    <= config_q;
    past_debounce  <= debounce_q;
    past_disc_time <= disc_time_q;
    past_rst_min   <= rst_min_q;
    past_rst_max   <= rst_max_q;
    past_ack       <= ack_bits;
    past_kept      <= pending_q & ~ack_bits;
    past_event     <= state_change | short_press;
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst) begin
      a_lock_sticky : assert (!past_lock || lock_q);
      a_locked_frozen :
      assert (!past_lock || ((prescale_q == past_prescale) && (config_q == past_config)
                             && (debounce_q == past_debounce) && (disc_time_q == past_disc_time)
                             && (rst_min_q == past_rst_min) && (rst_max_q == past_rst_max)));
      a_pending_kept : assert (((past_kept | past_event) & ~pending_q) == '0);
      a_pending_source : assert ((pending_q & ~(past_kept | past_event)) == '0);
      a_irq_definition : assert (pair_irq == (pending_q & mask_q & ~past_ack));
    end
    if (past_valid && !rst) begin
      a_locked_no_config_write : assert (!lock_q || (config_write == '0));
    end
  end

endmodule
