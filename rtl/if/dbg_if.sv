// dbg_if: the debug side of the core, driven by cmd_exec. Run-control
// requests are one-clock pulses. Every core register is visible at once in
// reg_view, so a multi-byte read can sample them all in one clock; writes go
// by index, only while halted. Data RAM access is granted in the phases the
// core leaves free, and not before the RAM initialization has ended.
interface dbg_if;
  import overseer_pkg::*;

  // Run control, one-clock pulses from cmd_exec
  logic halt_req;
  logic run_req;
  logic step_req;
  logic reset_req;
  // Core state
  logic running;
  logic halted;
  logic faulted;
  logic [FaultCodeWidth-1:0] fault_code;
  logic [PcWidth-1:0] fault_pc;
  logic [PcWidth-1:0] pc;  // address of the next instruction to execute
  logic in_interrupt;  // INT_EN = 0
  logic [HaltCauseWidth-1:0] halt_cause;  // why the core last stopped
  // Core registers: all of them by debug register index (DbgReg*), and a
  // write port by index
  logic [DbgRegCount-1:0][DataWidth-1:0] reg_view;
  logic [DbgRegIndexWidth-1:0] reg_index;
  logic reg_write;
  logic [DataWidth-1:0] reg_wdata;
  // Data RAM, physical address; a request is held until granted
  logic ram_read;
  logic ram_write;
  logic [RamAddrWidth-1:0] ram_addr;
  logic [DataWidth-1:0] ram_wdata;
  logic [DataWidth-1:0] ram_rdata;  // valid in the clock of ram_grant
  logic ram_parity_error;  // with ram_grant of a read: bad parity
  logic ram_grant;

  modport host(
      output halt_req,
      output run_req,
      output step_req,
      output reset_req,
      output reg_index,
      output reg_write,
      output reg_wdata,
      output ram_read,
      output ram_write,
      output ram_addr,
      output ram_wdata,
      input running,
      input halted,
      input faulted,
      input fault_code,
      input fault_pc,
      input pc,
      input in_interrupt,
      input halt_cause,
      input reg_view,
      input ram_rdata,
      input ram_parity_error,
      input ram_grant
  );
  modport core(
      input halt_req,
      input run_req,
      input step_req,
      input reset_req,
      input reg_index,
      input reg_write,
      input reg_wdata,
      input ram_read,
      input ram_write,
      input ram_addr,
      input ram_wdata,
      output running,
      output halted,
      output faulted,
      output fault_code,
      output fault_pc,
      output pc,
      output in_interrupt,
      output halt_cause,
      output reg_view,
      output ram_rdata,
      output ram_parity_error,
      output ram_grant
  );
endinterface
