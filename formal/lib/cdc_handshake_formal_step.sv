// cdc_handshake_formal_step: what the handshake proof observed one step of the
// solver's global clock before, so that a change between two steps can be set
// against the clock edges of that step. Read by Yosys's Verilog frontend, which
// models $global_clock (read_slang does not); hence fixed widths, no parameters.
module cdc_handshake_formal_step (
    input  logic       dst_clk,
    input  logic       dst_rst,
    input  logic       dst_valid,
    input  logic [3:0] dst_data,
    input  logic [2:0] requests,
    input  logic [2:0] decisions,
    output logic       step_seen,
    output logic       dst_clk_before,
    output logic       dst_rst_before,
    output logic       dst_valid_before,
    output logic [3:0] dst_data_before,
    output logic [2:0] requests_before,
    output logic [2:0] decisions_before
);

  // Nothing is known of the step before the first one.
  initial step_seen = 1'b0;

  always @($global_clock) begin
    step_seen        <= 1'b1;
    dst_clk_before   <= dst_clk;
    dst_rst_before   <= dst_rst;
    dst_valid_before <= dst_valid;
    dst_data_before  <= dst_data;
    requests_before  <= requests;
    decisions_before <= decisions;
  end

endmodule
