// dualch_debounce: one input filter. A change of the synchronized input is
// accepted once it has differed from the filtered level for DEBOUNCE tick
// clocks in an unbroken run; a bounce back starts the count again.
module dualch_debounce
  import dualch_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst,
    input  logic                   sync_in,
           dualch_timebase_if.user timebase,
           dualch_pair_if.filter   pair,
    output logic                   level
);

  logic                     level_q;
  logic [DebounceWidth-1:0] count_q;
  logic                     enabled;
  logic                     differs;
  logic                     count_reached;
  logic                     accept;

  assign enabled = pair.pair_config.enable;
  assign differs = sync_in != level_q;
  // One bit wider, so a DEBOUNCE lowered below a running count accepts at
  // the next tick instead of waiting for the count to wrap.
  assign count_reached = ({1'b0, count_q} + 1'b1) >= {1'b0, pair.debounce_ticks};
  assign accept = enabled && differs
      && ((pair.debounce_ticks == '0) || (timebase.tick && count_reached));

  always_ff @(posedge clk) begin
    if (rst) begin
      level_q <= 1'b0;
      count_q <= '0;
    end else begin
      // A disabled pair's filters track their inputs, so enabling a pair
      // starts from the present levels.
      if (!enabled || accept) begin
        level_q <= sync_in;
      end
      if (!enabled || !differs || accept) begin
        count_q <= '0;
      end else if (timebase.tick) begin
        count_q <= count_q + 1'b1;
      end
    end
  end

  assign level = level_q;

endmodule
