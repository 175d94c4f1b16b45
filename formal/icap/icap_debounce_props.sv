// icap_debounce_props: the debounce rule as clocked immediate assertions for
// SymbiYosys, bound into icap_debounce: a change is accepted exactly when it
// is due, the tick count stays at or below 254, the level moves only by an
// acceptance or while disabled, and events follow the edge select.
module icap_debounce_props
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

  logic                past_valid = 1'b0;
  logic                past_rst;
  logic [CHANNELS-1:0] past_level;
  logic [CHANNELS-1:0] past_moves;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    past_rst   <= rst;
    past_level <= level_q;
    for (int n = 0; n < CHANNELS; n++) begin
      past_moves[n] <= accept[n] || !chan_config[n].enable;
    end
  end

  always_comb begin
    if (!past_valid) begin
      assume (rst);
    end
  end

  always_ff @(posedge clk) begin
    if (past_valid && !past_rst && !rst) begin
      a_level_moves_by_accept : assert (((level_q ^ past_level) & ~past_moves) == '0);
    end
  end

  for (genvar n = 0; n < CHANNELS; n++) begin : g_channel
    always_ff @(posedge clk) begin
      if (past_valid && !past_rst && !rst) begin
        a_count_range : assert (count_q[n] <= 8'd254);
        a_accept_when_due :
        assert (accept[n] == (chan_config[n].enable && (sync_in[n] != level_q[n])
            && ((debounce_ticks[n] == '0)
                || (tick && ((9'(count_q[n]) + 9'd1) >= 9'(debounce_ticks[n]))))));
        a_event_by_edge_select :
        assert (event_valid[n] == (accept[n] && edge_selected(
            chan_config[n].edge_sel, sync_in[n]
        )));
      end
    end
  end

endmodule
