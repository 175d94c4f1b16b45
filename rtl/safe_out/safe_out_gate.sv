// safe_out_gate: the asynchronous safe path. One two-input gate per output,
// AND for a safe 0 and OR for a safe 1, so that the force net reaches each
// output through one input only and the path is glitch-free.
(* keep_hierarchy *)
module safe_out_gate #(
    parameter int unsigned OUTPUTS = 8,
    parameter logic [OUTPUTS-1:0] SAFE_VALUE = '0
) (
    input  logic [OUTPUTS-1:0] out_q,
    input  logic               safe_req_n,  // asynchronous pin, active low
    input  logic               rst,         // the block's reset, asserted at once
    output logic [OUTPUTS-1:0] out_drive
);

  logic drive_enable;
  // Unused when every output is safe at 0.
  /* verilator lint_off UNUSEDSIGNAL */
  logic force_safe;
  /* verilator lint_on UNUSEDSIGNAL */

  // drive_enable and force_safe are shared by all outputs; each comes from the
  // pin and the reset through one gate.
  assign drive_enable = safe_req_n & ~rst;
  assign force_safe   = ~drive_enable;

  for (genvar i = 0; i < OUTPUTS; i++) begin : g_output
    if (SAFE_VALUE[i]) begin : g_safe_one
      assign out_drive[i] = out_q[i] | force_safe;
    end else begin : g_safe_zero
      assign out_drive[i] = out_q[i] & drive_enable;
    end
  end

endmodule
