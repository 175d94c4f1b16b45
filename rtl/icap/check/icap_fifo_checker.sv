// icap_fifo_checker: the event FIFO's invariants: the count stays within the
// depth and equals pushes minus pops and the pointer distance; no write to a
// place whose entry stays; a clock's events go in channel order to consecutive
// places, only the highest channels are dropped and LOST counts them; a
// scoreboard checks that every pop returns the oldest entry, unchanged.
// A clock edge at time 0, before reset is applied, is never checked.
module icap_fifo_checker
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4,
    parameter int unsigned EVENT_DEPTH = 16,
    parameter int unsigned PtrWidth = $clog2(EVENT_DEPTH),
    parameter int unsigned CountWidth = $clog2(EVENT_DEPTH + 1)
) (
    input logic                                       clk,
    input logic                                       rst,
    input logic        [ TimeWidth-1:0]               time_value,
    input logic        [  CHANNELS-1:0]               event_valid,
    input logic        [  CHANNELS-1:0]               event_level,
    input logic                                       pop_request,
    input logic                                       clear,
    input logic                                       lost_clear,
    input logic                                       pop,
    input logic        [  CHANNELS-1:0]               push,
    input logic        [  CHANNELS-1:0][PtrWidth-1:0] push_addr,
    input icap_event_t [  CHANNELS-1:0]               push_entry,
    input logic        [  PtrWidth-1:0]               read_ptr_q,
    input logic        [  PtrWidth-1:0]               write_ptr_q,
    input logic        [CountWidth-1:0]               count_q,
    input logic        [ LostWidth-1:0]               lost_q,
    input icap_event_t                                head
);

  // Random initial state: checking starts once the reset has been seen at a
  // clock edge.
  bit reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (rst) reset_seen <= 1'b1;
  end

  int unsigned kept;
  int unsigned room;
  int unsigned events;
  int unsigned pushes;
  int unsigned drops;

  always_comb begin
    kept   = clear ? 0 : 32'(count_q) - 32'(pop);
    room   = EVENT_DEPTH - kept;
    events = $countones(event_valid);
    pushes = $countones(push);
    drops  = events - pushes;
  end

  a_count_bound :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) 32'(count_q) <= EVENT_DEPTH)
  else $error("icap_fifo: count above EVENT_DEPTH");

  a_count_pointers :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    PtrWidth'(count_q) == PtrWidth'(write_ptr_q - read_ptr_q))
  else $error("icap_fifo: count differs from the pointer distance");

  a_count_step :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> 32'(count_q) == $past(
      kept + pushes
  ))
  else $error("icap_fifo: count is not the entries kept plus the pushes");

  a_pop_needs_entry :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    pop == (pop_request && (count_q != '0)))
  else $error("icap_fifo: pop from an empty FIFO, or a read that did not pop");

  a_push_all_that_fit :
  assert property (@(posedge clk) disable iff (rst || !reset_seen)
    pushes == ((events < room) ? events : room))
  else $error("icap_fifo: an event dropped while there was room, or a push without room");

  a_lost_step :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) $past(
      !rst
  ) |-> 32'(lost_q) == $past(
      ((lost_clear ? 0 : 32'(lost_q)) + drops > 32'(LostMax))
      ? 32'(LostMax) : (lost_clear ? 0 : 32'(lost_q)) + drops
  ))
  else $error("icap_fifo: LOST does not count the dropped events");

  a_head_empty_zero :
  assert property (@(posedge clk) disable iff (rst || !reset_seen) count_q == '0 |-> head == '0)
  else $error("icap_fifo: an empty FIFO shows a head entry");

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    a_push_from_event :
    assert property (@(posedge clk) disable iff (rst || !reset_seen) push[n] |-> event_valid[n])
    else $error("icap_fifo: channel %0d pushed without an event", n);

    // Only the highest channels are dropped: a push implies every lower
    // channel's event of the clock was pushed too.
    if (n > 0) begin : g_lower
      a_drop_highest_first :
      assert property (@(posedge clk) disable iff (rst || !reset_seen)
        push[n] |-> (event_valid[n-1:0] & ~push[n-1:0]) == '0)
      else $error("icap_fifo: channel %0d pushed while a lower channel was dropped", n);
    end

    a_push_order :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      push[n] |-> 32'(push_addr[n]) == (32'(write_ptr_q) + 32'($countones(
        push & ((CHANNELS'(1) << n) - 1'b1)
    ))) % EVENT_DEPTH)
    else $error("icap_fifo: channel %0d not at its place in channel order", n);

    // The place written must not hold an entry that stays past this edge
    // (offsets from the first entry that stays, a pop freeing the read
    // place): that is both "no overwrite" and "no write to a full FIFO".
    a_no_overwrite :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      push[n] |-> 32'(PtrWidth'(push_addr[n] - read_ptr_q - PtrWidth'(pop))) >= kept)
    else $error("icap_fifo: channel %0d writes over an entry still in the FIFO", n);

    a_push_entry :
    assert property (@(posedge clk) disable iff (rst || !reset_seen)
      push[n] |-> push_entry[n].channel == ChannelIndexWidth'(n)
          && push_entry[n].level == event_level[n] && push_entry[n].timestamp == time_value)
    else $error("icap_fifo: channel %0d entry is not the event's channel, level and time", n);
  end

  // Scoreboard: a copy of the FIFO's contents in push order. Each clock the
  // head must be the oldest entry held; at each edge a pop removes it, a
  // clear empties the copy, and the clock's pushes follow in channel order.
  icap_event_t shadow[$];

  always @(posedge clk) begin
    if (rst || !reset_seen) begin
      shadow.delete();
    end else begin
      a_scoreboard_count :
      assert (shadow.size() == 32'(count_q))
      else $error("icap_fifo: %0d entries held, count says %0d", shadow.size(), count_q);
      if (shadow.size() != 0) begin
        a_scoreboard_head :
        assert (head == shadow[0])
        else $error("icap_fifo: head %h is not the oldest entry %h", head, shadow[0]);
      end
      if (clear) begin
        shadow.delete();
      end else if (pop && (shadow.size() != 0)) begin
        void'(shadow.pop_front());
      end
      for (int n = 0; n < CHANNELS; n++) begin
        if (push[n]) begin
          shadow.push_back(push_entry[n]);
        end
      end
    end
  end

  c_several_in_one_clock :
  cover property (@(posedge clk) disable iff (rst) $countones(push) >= 2);
  c_drop :
  cover property (@(posedge clk) disable iff (rst) drops != 0);
  c_push_on_pop_when_full :
  cover property (@(posedge clk) disable iff (rst)
    pop && (32'(count_q) == EVENT_DEPTH) && (push != '0));
  c_lost_saturated :
  cover property (@(posedge clk) disable iff (rst) (lost_q == LostMax) && (drops != 0));
  c_clear_with_events :
  cover property (@(posedge clk) disable iff (rst) clear && (event_valid != '0));
  c_full :
  cover property (@(posedge clk) disable iff (rst) 32'(count_q) == EVENT_DEPTH);

endmodule
