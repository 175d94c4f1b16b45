// icap_debounce_checker: per channel, a change is accepted exactly when it
// is due (enabled, input differs, DEBOUNCE ticks reached), the level moves
// only by an acceptance or while disabled, and events follow the edge select.
// A clock edge at time 0, before reset is applied, is never checked.
module icap_debounce_checker
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                                           clk,
    input logic                                           rst,
    input logic                                           tick,
    input logic         [CHANNELS-1:0]                    sync_in,
    input icap_config_t [CHANNELS-1:0]                    chan_config,
    input logic         [CHANNELS-1:0][DebounceWidth-1:0] debounce_ticks,
    input logic         [CHANNELS-1:0]                    level_q,
    input logic         [CHANNELS-1:0][DebounceWidth-1:0] count_q,
    input logic         [CHANNELS-1:0]                    accept,
    input logic         [CHANNELS-1:0]                    event_valid
);

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    logic due;

    assign due = chan_config[n].enable && (sync_in[n] != level_q[n])
        && ((debounce_ticks[n] == '0)
            || (tick && ((32'(count_q[n]) + 1) >= 32'(debounce_ticks[n]))));

    a_accept_when_due :
    assert property (@(posedge clk) disable iff (rst || $time == 0) accept[n] == due)
    else $error("icap_debounce: channel %0d accepted a change that was not due, or missed one", n);

    a_count_range :
    assert property (@(posedge clk) disable iff (rst || $time == 0) count_q[n] <= 8'd254)
    else $error("icap_debounce: channel %0d tick count out of range", n);

    // A running count holds between ticks and steps by one at a tick.
    a_count_steps_on_tick :
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
        !rst
    ) && (count_q[n] != '0) |-> count_q[n] == $past(
        count_q[n]
    ) + DebounceWidth'($past(
        tick
    )))
    else $error("icap_debounce: channel %0d tick count moved without a tick", n);

    a_level_moves_by_accept :
    assert property (@(posedge clk) disable iff (rst || $time == 0) $past(
        !rst
    ) && (level_q[n] != $past(
        level_q[n]
    )) |-> $past(
        accept[n] || !chan_config[n].enable
    ))
    else $error("icap_debounce: channel %0d level changed without an acceptance", n);

    a_event_by_edge_select :
    assert property (@(posedge clk) disable iff (rst || $time == 0)
      event_valid[n] == (accept[n] && edge_selected(
        chan_config[n].edge_sel, sync_in[n]
    )))
    else $error("icap_debounce: channel %0d event does not follow its edge select", n);

    c_accept_rising :
    cover property (@(posedge clk) disable iff (rst) accept[n] && sync_in[n]);
    c_accept_falling :
    cover property (@(posedge clk) disable iff (rst) accept[n] && !sync_in[n]);
    c_bounce_rejected :
    cover property (@(posedge clk) disable iff (rst)
      chan_config[n].enable && (count_q[n] != '0) ##1 (sync_in[n] == level_q[n]));
  end

endmodule
