// icap_debounce: per channel, the accepted level and a tick count of the
// current run in which the synchronized input differs from it; a change is
// accepted after DEBOUNCE_n ticks and is an event if its edge is selected.
module icap_debounce
  import icap_pkg::*;
#(
    parameter int unsigned CHANNELS = 4
) (
    input logic                                  clk,
    input logic                                  rst,
    input logic                   [CHANNELS-1:0] sync_in,
          icap_timebase_if.filter                timebase,
          icap_chan_if.filter                    link
);

  logic [CHANNELS-1:0]                    level_q;
  logic [CHANNELS-1:0][DebounceWidth-1:0] count_q;
  logic [CHANNELS-1:0]                    enabled;
  logic [CHANNELS-1:0]                    differs;
  logic [CHANNELS-1:0]                    count_reached;
  logic [CHANNELS-1:0]                    accept;

  always_comb begin
    for (int n = 0; n < CHANNELS; n++) begin
      enabled[n] = link.chan_config[n].enable;
      differs[n] = sync_in[n] != level_q[n];
      // Compared one bit wider, so a DEBOUNCE lowered below a running count
      // accepts at the next tick instead of waiting for the count to wrap.
      count_reached[n] = ({1'b0, count_q[n]} + 1'b1) >= {1'b0, link.debounce_ticks[n]};
      accept[n] = enabled[n] && differs[n] && count_reached[n]
          && (timebase.tick || (link.debounce_ticks[n] == '0));
      link.event_valid[n] = accept[n] && edge_selected(link.chan_config[n].edge_sel, sync_in[n]);
    end
  end

  always_ff @(posedge clk) begin
    if (rst) begin
      level_q <= '0;
      count_q <= '0;
    end else begin
      for (int n = 0; n < CHANNELS; n++) begin
        // A disabled channel tracks its input, so enabling it is never an event.
        if (!enabled[n] || accept[n]) begin
          level_q[n] <= sync_in[n];
        end
        if (!enabled[n] || !differs[n] || accept[n]) begin
          count_q[n] <= '0;
        end else if (timebase.tick) begin
          count_q[n] <= count_q[n] + 1'b1;
        end
      end
    end
  end

  assign link.level       = level_q;
  assign link.event_level = sync_in;

endmodule
