// dualch_regs_checker: LOCK never falls and freezes PRESCALE and every pair's
// configuration; PENDING is set by every change and short press and cleared
// only by an acknowledge; pair_irq is PENDING and MASK, low in the clock after
// an acknowledge; SHORT_COUNT counts short presses, saturating.
// A clock edge before reset is never checked.
module dualch_regs_checker
  import reg_port_pkg::*;
  import dualch_pkg::*;
#(
    parameter int unsigned PAIRS = 2
) (
    input logic                                                    clk,
    input logic                                                    rst,
    input logic                                                    lock_q,
    input logic           [PrescaleWidth-1:0]                      prescale_q,
    input dualch_config_t [        PAIRS-1:0]                      config_q,
    input logic           [        PAIRS-1:0][  DebounceWidth-1:0] debounce_q,
    input logic           [        PAIRS-1:0][     TimerWidth-1:0] disc_time_q,
    input logic           [        PAIRS-1:0][     TimerWidth-1:0] rst_min_q,
    input logic           [        PAIRS-1:0][     TimerWidth-1:0] rst_max_q,
    input logic           [        PAIRS-1:0]                      config_write,
    input logic           [        PAIRS-1:0]                      ack_bits,
    input logic           [        PAIRS-1:0]                      clear_bits,
    input logic           [        PAIRS-1:0]                      pending_q,
    input logic           [        PAIRS-1:0]                      mask_q,
    input logic           [        PAIRS-1:0]                      state_change,
    input logic           [        PAIRS-1:0]                      short_press,
    input dualch_state_e  [        PAIRS-1:0]                      pair_state,
    input logic           [        PAIRS-1:0][ShortCountWidth-1:0] short_count_q,
    input logic           [        PAIRS-1:0]                      pair_irq
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  a_lock_sticky :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) lock_q |=> lock_q)
  else $error("dualch_regs: LOCK fell without a reset");

  a_locked_prescale :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) lock_q |=> prescale_q == $past(
      prescale_q
  ))
  else $error("dualch_regs: PRESCALE changed while locked");

  a_locked_no_config_write :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) lock_q |-> config_write == '0)
  else $error("dualch_regs: a configuration write let through while locked");

  for (genvar p = 0; p < PAIRS; p++) begin : g_pair
    a_locked_config :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      lock_q |=> config_q[p] == $past(
        config_q[p]
    ) && debounce_q[p] == $past(
        debounce_q[p]
    ) && disc_time_q[p] == $past(
        disc_time_q[p]
    ) && rst_min_q[p] == $past(
        rst_min_q[p]
    ) && rst_max_q[p] == $past(
        rst_max_q[p]
    ))
    else $error("dualch_regs: pair %0d configuration changed while locked", p);

    a_config_by_write :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !config_write[p] |=> config_q[p] == $past(
        config_q[p]
    ) && debounce_q[p] == $past(
        debounce_q[p]
    ) && disc_time_q[p] == $past(
        disc_time_q[p]
    ) && rst_min_q[p] == $past(
        rst_min_q[p]
    ) && rst_max_q[p] == $past(
        rst_max_q[p]
    ))
    else $error("dualch_regs: pair %0d configuration changed without a write", p);

    a_pending_set :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      state_change[p] || short_press[p] |=> pending_q[p])
    else $error("dualch_regs: pair %0d change did not set PENDING", p);

    a_pending_source :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !pending_q[p] && !state_change[p] && !short_press[p] |=> !pending_q[p])
    else $error("dualch_regs: pair %0d PENDING set without a change", p);

    a_pending_ack :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      pending_q[p] && !ack_bits[p] |=> pending_q[p])
    else $error("dualch_regs: pair %0d PENDING cleared without an acknowledge", p);

    a_irq_definition :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      1'b1 |=> pair_irq[p] == (pending_q[p] && mask_q[p] && !$past(
        ack_bits[p]
    )))
    else $error("dualch_regs: pair %0d interrupt differs from PENDING and MASK", p);

    a_short_count_step :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      !(clear_bits[p] && (pair_state[p] != StateFault))
          |=> short_count_q[p] == $past(
        short_count_q[p]
    ) + ShortCountWidth'($past(
        short_press[p] && (short_count_q[p] != ShortCountMax)
    )))
    else $error("dualch_regs: pair %0d SHORT_COUNT did not count the short presses", p);

    a_short_count_clear :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      clear_bits[p] && (pair_state[p] != StateFault)
          |=> short_count_q[p] == ShortCountWidth'($past(
        short_press[p]
    )))
    else $error("dualch_regs: pair %0d CLEAR outside FAULT did not clear SHORT_COUNT", p);

    c_irq :
    cover property (@(posedge clk) disable iff (rst) pair_irq[p]);
    c_change_at_ack :
    cover property (@(posedge clk) disable iff (rst) ack_bits[p] && state_change[p]);
    c_short_count_saturated :
    cover property (@(posedge clk) disable iff (rst)
      short_press[p] && (short_count_q[p] == ShortCountMax));
  end

  c_lock :
  cover property (@(posedge clk) disable iff (rst) lock_q);

endmodule
