// icap_fifo_props: the event FIFO's invariants as clocked immediate
// assertions for SymbiYosys, bound into icap_fifo: the count equals the
// pushes minus the pops since reset or the last clear (an independent count
// kept here), never exceeds EVENT_DEPTH and is the pointer distance; no write
// to a place whose entry stays (so none to a full FIFO); a clock's events go
// to consecutive places in channel order, all that fit; LOST counts the rest.
module icap_fifo_props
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

  logic                      past_valid = 1'b0;
  logic                      past_rst;
  logic [        31:0]       shadow_count;
  logic [        31:0]       past_lost_expected;

  logic [        31:0]       events;
  logic [        31:0]       pushes;
  logic [        31:0]       kept;
  logic [        31:0]       room;
  logic [        31:0]       lost_expected;
  logic [CHANNELS-1:0][31:0] lower_pushes;
  logic                      shadow_pop;

  always_comb begin
    events = '0;
    pushes = '0;
    for (int n = 0; n < CHANNELS; n++) begin
      lower_pushes[n] = pushes;
      events = events + 32'(event_valid[n]);
      pushes = pushes + 32'(push[n]);
    end
  end

  // The independent count pops only what it holds itself.
  assign shadow_pop = pop_request && (shadow_count != '0);
  assign kept = clear ? '0 : 32'(count_q) - 32'(pop);
  assign room = EVENT_DEPTH - kept;
  assign lost_expected = ((lost_clear ? '0 : 32'(lost_q)) + (events - pushes) > 32'(LostMax))
      ? 32'(LostMax) : (lost_clear ? '0 : 32'(lost_q)) + (events - pushes);

  always_ff @(posedge clk) begin
    past_valid         <= 1'b1;
    past_rst           <= rst;
    past_lost_expected <= lost_expected;
    if (rst) begin
      shadow_count <= '0;
    end else begin
      shadow_count <= (clear ? '0 : shadow_count - 32'(shadow_pop)) + pushes;
    end
  end

  // The design starts in reset; every input is free afterwards.
  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_count_is_pushes_minus_pops : assert (32'(count_q) == shadow_count);
      a_count_bound : assert (32'(count_q) <= EVENT_DEPTH);
      a_count_pointers : assert (PtrWidth'(count_q) == PtrWidth'(write_ptr_q - read_ptr_q));
      a_pop_needs_entry : assert (pop == (pop_request && (count_q != '0)));
      a_push_all_that_fit : assert (pushes == ((events < room) ? events : room));
      a_lost_step : assert (32'(lost_q) == past_lost_expected);
      a_head_empty_zero : assert ((count_q != '0) || (head == '0));
    end
  end

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    always_ff @(posedge clk) begin
      if (past_valid && !past_rst && !rst) begin
        a_push_from_event : assert (!push[n] || event_valid[n]);
        a_drop_highest_first :
        assert (!push[n] || ((event_valid & ~push & ((CHANNELS'(1) << n) - 1'b1)) == '0));
        a_push_order :
        assert (!push[n] || (32'(push_addr[n]) == (32'(write_ptr_q) + lower_pushes[n]) % EVENT_DEPTH));
        // Offset from the first entry that stays: a pop frees the read place.
        a_no_overwrite :
        assert (!push[n] || (32'(PtrWidth'(push_addr[n] - read_ptr_q - PtrWidth'(pop))) >= kept));
        a_push_entry :
        assert (!push[n] || ((push_entry[n].channel == ChannelIndexWidth'(n))
            && (push_entry[n].level == event_level[n]) && (push_entry[n].timestamp == time_value)));
      end
    end
    for (genvar other = n + 1; other < CHANNELS; other++) begin : g_other
      always_ff @(posedge clk) begin
        if (past_valid && !past_rst && !rst) begin
          a_distinct_addresses :
          assert (!(push[n] && push[other]) || (push_addr[n] != push_addr[other]));
        end
      end
    end
  end

endmodule
