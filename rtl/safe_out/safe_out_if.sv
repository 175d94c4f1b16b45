// safe_out_if: between the register file and the output control of
// overseer_safe_out: command, configuration, unlock and the software safe
// request one way, state and causes back.
interface safe_out_if #(
    parameter int unsigned OUTPUTS = 8,
    parameter int unsigned FAULT_INPUTS = 2
);
  import safe_out_pkg::*;

  logic                                command_write;
  logic             [     OUTPUTS-1:0] command_data;
  logic                                unlock;
  logic                                sw_request;
  safe_out_timing_t                    timing;
  logic             [     OUTPUTS-1:0] tp_enable;
  logic                                safe;
  logic             [  CauseWidth-1:0] active;
  logic             [  CauseWidth-1:0] cause;
  logic             [FAULT_INPUTS-1:0] fault_active;
  logic             [FAULT_INPUTS-1:0] fault_cause;
  logic                                settled;
  logic                                pulse;
  logic             [     OUTPUTS-1:0] command;
  logic             [     OUTPUTS-1:0] drive;
  logic             [     OUTPUTS-1:0] readback;
  logic             [     OUTPUTS-1:0] rb_fault;
  logic             [     OUTPUTS-1:0] tp_fault;

  modport regs(
      output command_write,
      output command_data,
      output unlock,
      output sw_request,
      output timing,
      output tp_enable,
      input safe,
      input active,
      input cause,
      input fault_active,
      input fault_cause,
      input settled,
      input pulse,
      input command,
      input drive,
      input readback,
      input rb_fault,
      input tp_fault
  );
  modport ctrl(
      input command_write,
      input command_data,
      input unlock,
      input sw_request,
      input timing,
      input tp_enable,
      output safe,
      output active,
      output cause,
      output fault_active,
      output fault_cause,
      output settled,
      output pulse,
      output command,
      output drive,
      output readback,
      output rb_fault,
      output tp_fault
  );
endinterface
