// safe_out_regs_props: an unlock only from the second key byte, written
// while armed, in the safe state, settled and with no cause active.
module safe_out_regs_props
  import reg_port_pkg::*;
  import safe_out_pkg::*;
(
    input logic                        clk,
    input logic [SafeOutAddrWidth-1:0] addr,
    input logic [    RegDataWidth-1:0] wdata,
    input logic                        write,
    input logic                        armed_q,
    input logic                        safe,
    input logic                        settled,
    input logic [      CauseWidth-1:0] active,
    input logic                        unlock
);

  logic past_valid = 1'b0;

  always_ff @(posedge clk) begin
    past_valid <= 1'b1;
    if (past_valid) begin
      a_unlock_rule :
      assert (!unlock || (write && (addr == RegKey) && (wdata == UnlockSecond)
          && armed_q && safe && settled && (active == '0)));
      a_armed_only_safe : assert (!armed_q || safe);
    end
  end

endmodule
