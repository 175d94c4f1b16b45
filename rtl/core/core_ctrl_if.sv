// core_ctrl_if: run control. run_ctrl turns the phase and the run state into
// the strobes of the cycle (capture, commit, boundary decisions); the units
// report their faults, the interrupt due and the squashed slot back to it.
// The core top feeds it the debug port's requests.
interface core_ctrl_if;
  import overseer_pkg::*;

  // Debug port requests (one-clock pulses) and register access
  logic halt_req;
  logic run_req;
  logic step_req;
  logic reset_req;
  logic reg_write;
  logic [DbgRegIndexWidth-1:0] reg_index;
  logic [DataWidth-1:0] reg_wdata;
  // Run state
  logic running;
  logic halted;
  logic faulted;
  logic [FaultCodeWidth-1:0] fault_code;
  logic [PcWidth-1:0] fault_pc;
  logic [HaltCauseWidth-1:0] halt_cause;  // why the core last stopped
  // Strobes of the cycle, from run_ctrl
  logic fetch_capture;  // Q2 running: load the instruction register
  logic exec_capture;  // Q3 running: operand read and captured
  logic ram_read_phase;  // Q3 running: the core owns the RAM read
  logic boundary;  // Q4 running: its edge is a boundary
  logic commit;  // boundary without a fault: writes apply
  logic halt_at_boundary;  // commit, and the core halts here
  logic irq_take;  // commit, and the interrupt entry is made
  logic reg_write_en;  // debug register write, only when halted
  logic core_reset;  // architectural registers to reset values
  // Data RAM initialization after the block reset, from ram_init
  logic ram_init_busy;  // writing zeros: no start, no host grant
  logic ram_init_last;  // the last initialization write is in this clock
  logic [RamAddrWidth-1:0] ram_init_addr;
  // Hardware breakpoints: the next instruction is at enabled breakpoint i
  logic [BreakpointCount-1:0] breakpoint_hit;
  // Reports from the units, valid in Q3 and Q4
  logic fault_undefined;
  logic fault_stack_overflow;
  logic fault_stack_underflow;
  logic fault_retfie_outside;
  logic fault_ram_range;
  logic fault_ram_parity;
  logic irq_due;
  logic squash;  // this slot is a squashed instruction

  modport ctrl(
      input halt_req,
      input run_req,
      input step_req,
      input reset_req,
      input reg_write,
      output running,
      output halted,
      output faulted,
      output fault_code,
      output fault_pc,
      output halt_cause,
      output fetch_capture,
      output exec_capture,
      output ram_read_phase,
      output boundary,
      output commit,
      output halt_at_boundary,
      output irq_take,
      output reg_write_en,
      output core_reset,
      input fault_undefined,
      input fault_stack_overflow,
      input fault_stack_underflow,
      input fault_retfie_outside,
      input fault_ram_range,
      input fault_ram_parity,
      input irq_due,
      input ram_init_busy,
      input ram_init_last,
      input breakpoint_hit
  );
  modport init(  // ram_init
      output ram_init_busy,
      output ram_init_last,
      output ram_init_addr
  );
  modport decoder(  // decoder
      input fetch_capture,
      input core_reset,
      input squash,
      output fault_undefined
  );
  modport regfile(
      input halted,
      input fetch_capture,
      input exec_capture,
      input ram_read_phase,
      input commit,
      input core_reset,
      input reg_write_en,
      input reg_index,
      input reg_wdata,
      input ram_init_busy,
      input ram_init_addr,
      output fault_ram_range,
      output fault_ram_parity
  );
  modport pcstack(
      input boundary,
      input commit,
      input halt_at_boundary,
      input irq_take,
      input core_reset,
      input reg_write_en,
      input reg_index,
      input reg_wdata,
      input irq_due,
      output fault_stack_overflow,
      output fault_stack_underflow,
      output squash,
      output breakpoint_hit
  );
  modport irq(
      input boundary,
      input commit,
      input irq_take,
      input core_reset,
      input reg_write_en,
      input reg_index,
      input reg_wdata,
      output fault_retfie_outside,
      output irq_due
  );
  modport debug(  // core_ports
      output halt_req,
      output run_req,
      output step_req,
      output reset_req,
      output reg_write,
      output reg_index,
      output reg_wdata,
      input running,
      input halted,
      input faulted,
      input fault_code,
      input fault_pc,
      input halt_cause
  );
endinterface
