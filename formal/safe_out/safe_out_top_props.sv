// safe_out_top_props: at the pins, every output at its safe value in
// the safe state, and while the safe request or the gates' reset forces it.
// The design starts in reset (rst_n low, and the block's reset flop set, so
// that every flop takes the reset at the first edge); every pin is free
// afterwards.
module safe_out_top_props #(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               rst,
    input logic               gate_rst,
    input logic               safe_req_n,
    input logic               safe_state,
    input logic [OUTPUTS-1:0] out_drive
);

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
  end

  always_comb begin
    if (!past_valid) begin
      assume (!rst_n && rst);
    end
    a_forced_safe : assert (!(!safe_req_n || gate_rst) || (out_drive == SAFE_VALUE));
    if (past_valid) begin
      a_safe_state_outputs : assert (!safe_state || (out_drive == SAFE_VALUE));
    end
  end

endmodule
