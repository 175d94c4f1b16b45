// lockstep_delay: a DELAY-clock data pipeline, the time diversity between the
// two sides of a lockstep pair. Not reset: it carries data (and, in the pair,
// the shadow's reset itself); every user waits DELAY clocks for it to flush.
module lockstep_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DELAY = 2
) (
    input  logic             clk,
    input  logic [WIDTH-1:0] data_in,
    output logic [WIDTH-1:0] data_out
);

  if (DELAY < 1) begin : g_bad_delay
    $error("lockstep_delay: DELAY must be at least 1");
  end

  logic [DELAY-1:0][WIDTH-1:0] stage_q;

  always_ff @(posedge clk) begin
    stage_q[0] <= data_in;
    for (int unsigned i = 1; i < DELAY; i++) begin
      stage_q[i] <= stage_q[i-1];
    end
  end

  assign data_out = stage_q[DELAY-1];

endmodule
