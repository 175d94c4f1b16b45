// sync_2ff: two-flop synchronizer for asynchronous inputs; the only place in
// the design where an asynchronous signal enters the clock domain.
module sync_2ff #(
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst,
    input  logic [WIDTH-1:0] async_in,
    output logic [WIDTH-1:0] sync_out
);

  // The first stage may go metastable; only the second stage is used.
  (* async_reg = "true" *)logic [WIDTH-1:0] meta_stage;
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_stage;

  always_ff @(posedge clk) begin
    if (rst) begin
      meta_stage <= RESET_VALUE;
      sync_stage <= RESET_VALUE;
    end else begin
      meta_stage <= async_in;
      sync_stage <= meta_stage;
    end
  end

  assign sync_out = sync_stage;

endmodule
